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
known_file=$root/dv/tests/known_issues.txt
logs=$build/logs
mkdir -p "$logs"
cd "$root" || exit 2

# Test lines: name build seed limit_seconds [plusargs...]
mapfile -t tests < <(grep -v '^\s*#' "$list" | grep -v '^\s*$')
configs=$(printf '%s\n' "${tests[@]}" | awk '{print $2}' | sort -u)

# Builds, each failed one fails its tests. Compile jobs are shared out so
# that the builds together use about one job per core.
targets=""
for c in $configs; do targets="$targets $build/$c/Vamb_tb_top"; done
count=$(echo "$configs" | wc -w)
compile_jobs=$(( (jobs + count - 1) / count ))
make --no-print-directory -k -j "$jobs" -f "$root/dv/tb/tb.mk" TB_JOBS="$compile_jobs" \
  TB_COVERAGE="${coverage:+1}" $targets
[ -n "$coverage" ] && mkdir -p "$coverage"

run_one() {
  local name=$1 cfg=$2 seed=$3 limit=$4; shift 4
  local id="${name}.${cfg}.${seed}" bin="$build/$cfg/Vamb_tb_top" log="$logs/${name}.${cfg}.${seed}.log"
  local verdict
  if [ ! -x "$bin" ]; then
    echo "build failed" > "$log"
    verdict=FAIL
  else
    timeout "$limit" "$bin" +TEST="$name" +SEED="$seed" +verilator+quiet \
      ${AMB_COVERAGE_DIR:+"+verilator+coverage+file+$AMB_COVERAGE_DIR/top_$id.dat"} "$@" > "$log" 2>&1
    if grep -q "^PASS $name\$" "$log" && ! grep -q "^FAIL " "$log"; then verdict=PASS; else verdict=FAIL; fi
  fi
  echo "$verdict $id"
}
export -f run_one
export build logs

# Longest limits first, so that the slowest tests do not start last
results=$(printf '%s\n' "${tests[@]}" | sort -s -k4,4nr | xargs -P "$jobs" -I{} bash -c 'run_one {}')

passed=0; failed=0; known_failed=0; known_passed=0
while read -r verdict id; do
  name=${id%%.*}
  if [ -f "$known_file" ] && grep -q "^$name\b" "$known_file"; then
    if [ "$verdict" = PASS ]; then
      known_passed=$((known_passed + 1)); passed=$((passed + 1))
      echo "PASS $id (listed as a known issue)"
    else
      known_failed=$((known_failed + 1)); echo "KNOWN $id (log $logs/$id.log)"
    fi
  elif [ "$verdict" = PASS ]; then
    passed=$((passed + 1)); echo "PASS $id"
  else
    failed=$((failed + 1)); echo "FAIL $id (log $logs/$id.log)"
  fi
done < <(printf '%s\n' "$results" | sort -k2)

echo "known issues: $known_failed still failing, $known_passed now passing"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
