#!/usr/bin/env bash
# ============================================================================
# ci.sh : CI steps with one closing count
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}
mkdir -p "$out"
cd "$root" || exit 2
export BUILD_DIR=$out

summary="$out/ci-results.txt"
: >"$summary"
cores=$(nproc)

# Every compile of a Verilator build goes through the launcher, which admits
# it by free memory and calls ccache where installed. The cache shares the
# runtime library and the unmutated modules of the mutant builds. Slots are
# kept here because each mutant row has a build folder of its own.
export OBJCACHE=$root/scripts/compile.sh CCACHE_DIR=$out/ccache
export AMB_COMPILE_LOCKS=$out/compile-slots

# A step that exits non-zero without a FAIL line of its own has crashed
run_step() {
  local name=$1; shift
  local log="$out/ci-$name.log"
  local start=$SECONDS
  # A subshell of its own, so that times counts this step alone and not the
  # steps that ended before it in the background
  ( "$@"; echo "$?" >"$out/ci-$name.status"; times >"$out/ci-$name.times" ) >"$log" 2>&1
  local status
  status=$(cat "$out/ci-$name.status" 2>/dev/null || echo 1)
  if [ "$status" -ne 0 ] && ! grep -q '^FAIL ' "$log"; then
    echo "FAIL $name (exit $status)" >>"$log"
  fi

  # CPU time of the step's processes, the second line of times
  local cpu
  cpu=$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($i, t, /[ms]/); sum += 60 * t[1] + t[2] } }
             END { printf "%d", sum }' "$out/ci-$name.times" 2>/dev/null)
  echo "INFO step $name $((SECONDS - start)) s, ${cpu:-unknown} CPU s" >>"$log"
}

# Logs are printed in step order, each once its step has ended
show() {
  for name; do
    echo "== $name"
    tee -a "$summary" <"$out/ci-$name.log"
  done
}

# ============================================================================
# Steps
# ============================================================================

# The test step writes the coverage data that the coverage step reports on
coverage_data=$out/coverage/data
rm -rf "$coverage_data"

# Steps share the machine from four cores up, the mutants at low priority so
# that the test step keeps its cores. CI runs the fixed mutant sample, a third
# of the table, with a job per core, so that it fills the machine once the
# test step has ended. Below four cores the steps run one at a time.
if [ "$cores" -ge 4 ]; then
  run_step lint bash scripts/lint.sh &
  run_step elab bash scripts/elab.sh &
  run_step formal make -s formal-ci &
  run_step test env AMB_COVERAGE_DIR="$coverage_data" bash scripts/test.sh &
  testing=$!
  run_step mutants env MUTANT_JOBS=$cores nice -n 10 python3 scripts/mutants.py run --sample &
  wait "$testing"
  run_step coverage make -s coverage COVERAGE_RUN=0
  wait
else
  run_step lint bash scripts/lint.sh
  run_step elab bash scripts/elab.sh
  run_step formal make -s formal-ci
  run_step test env AMB_COVERAGE_DIR="$coverage_data" bash scripts/test.sh
  run_step coverage make -s coverage COVERAGE_RUN=0
  run_step mutants env MUTANT_JOBS=$cores python3 scripts/mutants.py run --sample
fi
show lint elab formal test coverage mutants

passed=$(grep -c '^PASS ' "$summary")
failed=$(grep -c '^FAIL ' "$summary")
known=$(grep -c '^KNOWN ' "$summary")
echo "known: $known (runs failing as dv/tests/known_issues.txt lists, waived mutants and mutant proofs run outside CI)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
