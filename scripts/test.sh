#!/usr/bin/env bash
# ============================================================================
# test.sh : unit, model and top-level test suites
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/test
mkdir -p "$out"
cd "$root" || exit 2

# Suites by name, all of them when none is given: unit cut model sweep galois top fault sched-int
selected=${*:-unit cut model sweep galois top fault sched-int}
for choice in $selected; do
  case $choice in
    unit | unit-* | cut | model | sweep | galois | top | fault | sched-int) ;;
    *) echo "FAIL test (unknown suite $choice)"; exit 1 ;;
  esac
done

# With AMB_COVERAGE_DIR set, the unit and top-level builds carry coverage and
# every simulation writes its data file there
if [ -n "${AMB_COVERAGE_DIR:-}" ]; then
  mkdir -p "$AMB_COVERAGE_DIR"
  export AMB_COVERAGE_DIR
  export AMB_UNIT_VFLAGS="${AMB_UNIT_VFLAGS:-} --coverage-line --coverage-user"
fi

# A suite must print PASS or FAIL lines; a crash or a silent suite is a failure
run_suite() {
  local name=$1; shift
  local log="$out/$name.log"
  local start=$SECONDS
  "$@" >"$log" 2>&1
  local status=$?
  grep -E '^(PASS|FAIL|KNOWN) ' "$log"
  sed -n 's/^cut \(.*\): PASS$/PASS cut-\1/p' "$log"
  if [ $status -ne 0 ] && ! grep -q '^FAIL ' "$log"; then
    echo "FAIL $name (exit $status, see $log)"
  elif ! grep -qE '^(PASS|FAIL|KNOWN) |^cut .*: PASS$' "$log"; then
    echo "FAIL $name (no result lines, see $log)"
  fi
  local wall=$((SECONDS - start))
  times >"$out/$name.times"
  echo "INFO suite $name $wall s, $(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($i, t, /[ms]/); sum += 60 * t[1] + t[2] } }
                                         END { printf "%d", sum }' "$out/$name.times") CPU s"
}
export -f run_suite
export out

# The longest suites are listed first, so that they start first, in the
# order of their measured wall-clock time with coverage on the shared
# machine. Unit suites that build in turn take longer than their CPU time
# suggests.
long_units="amb_misr amb_seq amb_regs amb_occ amb_prpg amb_mem amb_hold"
suites() {
  echo "top bash dv/scripts/run_tests.sh"
  echo "fault make -s fault-ci"
  echo "sched-int make -s sched-int"
  echo "cut make -s -f dv/tb/cut_selftest/cut_selftest.mk cut-selftest"
  for unit in $long_units; do
    [ -f "dv/unit/$unit/run.sh" ] && echo "unit-$unit bash dv/unit/$unit/run.sh"
  done
  echo "unit-amb_sched bash dv/sched/run.sh"
  echo "galois make -s galois"
  for script in dv/unit/*/run.sh; do
    unit=$(basename "$(dirname "$script")")
    [[ " $long_units " == *" $unit "* ]] && continue
    [ -f "$script" ] && echo "unit-$unit bash $script"
  done
  echo "sweep make -s topup-sweep-ci"
  echo "model make -s model-selftest"
}

# Model files that several suites need are made once, so that no two
# suites write them at the same time
model=${BUILD_DIR:-$root/build}/model
if ! make -s "$model/amb_poly_table.h" "$model/libamb_model.so" >"$out/model-prepare.log" 2>&1; then
  echo "FAIL model-prepare (see $out/model-prepare.log)"
fi

# Each suite runs its own jobs, so only a few run side by side
cores=$(nproc)
parallel=${SUITES:-$(( cores < 4 ? 1 : cores / 2 ))}
suites | while read -r name command; do
  for choice in $selected; do
    if [ "$name" = "$choice" ] || [[ "$name" == "$choice"-* ]]; then
      echo "$name $command"
      break
    fi
  done
done | xargs -P "$parallel" -L 1 bash -c 'run_suite "$@"' _
