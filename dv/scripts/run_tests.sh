#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : builds and runs the listed top-level tests in parallel
# ============================================================================
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
list=${1:-$root/dv/tests/cases/fast.cfg}
jobs=${JOBS:-$(nproc)}
coverage=${AMB_COVERAGE_DIR:-}
build=${BUILD_DIR:-$root/build}/tb${coverage:+-cov}
wall_factor=4
times_file=${list%.cfg}.times
logs=$build/logs
mkdir -p "$logs"
cd "$root" || exit 2

# Test lines: name build seed cpu_limit_seconds [plusargs...]
mapfile -t tests < <(grep -v '^\s*#' "$list" | grep -v '^\s*$')

# CPU seconds of the processes this shell has waited for, from a file
# written by times
cpu_sum() {
  awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($i, t, /[ms]/); sum += 60 * t[1] + t[2] } }
       END { printf "%d", sum }' "$1"
}
export -f cpu_sum

# ============================================================================
# Order
# ============================================================================

# Tests run longest first by the CPU seconds recorded in the list's times
# file (make tb-times), keyed name.build.seed. Tests without a record go
# ahead of them, longest limit first.
order=$(printf '%s\n' "${tests[@]}" |
  awk -v times="$times_file" '
    BEGIN { while ((getline line < times) > 0) if (line !~ /^#/) { split(line, f, " "); cpu[f[1]] = f[2] } }
    { id = $1 "." $2 "." $3; print (id in cpu ? 0 : 1), (id in cpu ? cpu[id] : $4), NR, $0 }' |
  sort -s -k1,1nr -k2,2gr -k3,3n | cut -d' ' -f4-)

# Builds start in the order of their first test
configs=$(printf '%s\n' "$order" | awk '!seen[$2]++ { print $2 }')
count=$(echo "$configs" | wc -w)

# ============================================================================
# Builds
# ============================================================================

# Every build runs at once in the background and writes its exit status, and
# each test waits only for its own build. Compile jobs are shared out so that
# the builds together use about one job per core. The model library is made
# first because every build links it.
start=$SECONDS
rm -f "$build"/*/build.status
make --no-print-directory -s -f "$root/dv/tb/tb.mk" TB_COVERAGE="${coverage:+1}" \
  "$build/model/libamb_model_tb.a" > "$build/model.log" 2>&1
model_status=$?
compile_jobs=$(( (jobs + count - 1) / count ))
build_one() {
  local cfg=$1
  mkdir -p "$build/$cfg"
  if [ "$model_status" -eq 0 ]; then
    make --no-print-directory -f "$root/dv/tb/tb.mk" TB_JOBS="$compile_jobs" \
      TB_COVERAGE="${coverage:+1}" "$build/$cfg/Vamb_tb_top" > "$build/$cfg/make.log" 2>&1
    echo $? > "$build/$cfg/build.status"
  else
    cat "$build/model.log" > "$build/$cfg/make.log"
    echo "$model_status" > "$build/$cfg/build.status"
  fi
  times > "$build/$cfg/build.times"
}
export -f build_one
export build root coverage compile_jobs model_status
printf '%s\n' $configs | xargs -P "$jobs" -I{} bash -c 'build_one {}' &
builder=$!
[ -n "$coverage" ] && mkdir -p "$coverage"
: > "$build/times.txt"

# ============================================================================
# Tests
# ============================================================================

run_one() {
  local name=$1 cfg=$2 seed=$3 limit=$4; shift 4
  local id="${name}.${cfg}.${seed}" bin="$build/$cfg/Vamb_tb_top" log="$logs/${name}.${cfg}.${seed}.log"
  local verdict status=build
  while [ ! -s "$build/$cfg/build.status" ] && kill -0 "$builder" 2>/dev/null; do sleep 2; done
  if [ "$(cat "$build/$cfg/build.status" 2>/dev/null)" != 0 ] || [ ! -x "$bin" ]; then
    { echo "build failed"; tail -n 40 "$build/$cfg/make.log"; } > "$log"
    verdict=FAIL
  else
    local begin=$SECONDS cpu
    AMB_WALL_FACTOR=$wall_factor bash "$root/scripts/limit.sh" "$limit" "$bin" +TEST="$name" +SEED="$seed" \
      +verilator+quiet ${AMB_COVERAGE_DIR:+"+verilator+coverage+file+$AMB_COVERAGE_DIR/top_$id.dat"} "$@" \
      > "$log" 2>&1
    status=$?
    local wall=$((SECONDS - begin))
    times > "$logs/$id.times"
    cpu=$(cpu_sum "$logs/$id.times")
    echo "$id $cpu $wall" >> "$build/times.txt"

    # A stopped run ends its log with the reason, which is no verdict. Only
    # an ignored SIGTERM or SIGXCPU ends in a SIGKILL of the limits' own.
    local reason=
    if [ "$status" -eq 124 ] || { [ "$status" -eq 137 ] && [ "$wall" -ge $((limit * wall_factor)) ]; }; then
      reason="the wall-clock backstop of $((limit * wall_factor)) s"
    elif [ "$status" -eq 152 ] || { [ "$status" -eq 137 ] && [ "$cpu" -ge "$limit" ]; }; then
      reason="the CPU limit of $limit s"
    elif [ "$status" -eq 137 ]; then
      reason="signal 9 from outside the test after $cpu CPU s"
    fi
    if [ -n "$reason" ]; then
      [ -n "$(tail -c 1 "$log")" ] && echo >> "$log"
      echo "STOPPED by $reason, without a verdict" >> "$log"
    fi

    if grep -q "^PASS $name\$" "$log" && ! grep -q "^FAIL " "$log"; then verdict=PASS; else verdict=FAIL; fi
  fi
  echo "$verdict $id $status"
}
export -f run_one
export logs builder wall_factor

results=$(printf '%s\n' "$order" | xargs -P "$jobs" -I{} bash -c 'run_one {}')
wait "$builder"

# Build figures, each build's CPU seconds and the span of all of them
build_cpu=0
for cfg in $configs; do
  if [ "$(cat "$build/$cfg/build.status" 2>/dev/null)" != 0 ]; then
    echo "INFO build $cfg failed, see $build/$cfg/make.log"
  fi
  [ -f "$build/$cfg/build.times" ] && build_cpu=$((build_cpu + $(cpu_sum "$build/$cfg/build.times")))
done
echo "INFO $count builds, $build_cpu CPU s, tests $(awk '{ sum += $2 } END { printf "%d", sum }' "$build/times.txt") CPU s, $((SECONDS - start)) s in all"

# ============================================================================
# Results
# ============================================================================

# A failed run is KNOWN only when its log shows exactly the failure that
# dv/tests/known_issues.txt lists for its test, build and seed
passed=0; failed=0; known_failed=0; known_passed=0
if ! problem=$(bash "$root/scripts/known.sh" 2>&1); then
  failed=$((failed + 1)); echo "FAIL known_issues ($problem)"
fi
while read -r verdict id status; do
  IFS=. read -r name cfg seed <<< "$id"
  bash "$root/scripts/known.sh" "$name" "$cfg" "$seed" "$logs/$id.log" "$status" 2>/dev/null
  match=$?
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    if [ "$match" -le 1 ]; then
      known_passed=$((known_passed + 1)); echo "PASS $id (listed as a known issue)"
    else
      echo "PASS $id"
    fi
  elif [ "$match" -eq 0 ]; then
    known_failed=$((known_failed + 1)); echo "KNOWN $id (log $logs/$id.log)"
  elif [ "$match" -eq 1 ]; then
    failed=$((failed + 1)); echo "FAIL $id (log $logs/$id.log, not the failure listed as a known issue)"
  else
    failed=$((failed + 1)); echo "FAIL $id (log $logs/$id.log)"
  fi
done < <(printf '%s\n' "$results" | sort -k2)

echo "known issues: $known_failed still failing, $known_passed now passing"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
