#!/usr/bin/env bash
# ============================================================================
# test.sh : unit, model and top-level test suites
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/test
mkdir -p "$out"
cd "$root" || exit 2

# A suite must print PASS or FAIL lines; a crash or a silent suite is a failure
run_suite() {
  local name=$1; shift
  local log="$out/$name.log"
  "$@" >"$log" 2>&1
  local status=$?
  grep -E '^(PASS|FAIL|KNOWN) ' "$log"
  sed -n 's/^cut \(.*\): PASS$/PASS cut-\1/p' "$log"
  if [ $status -ne 0 ] && ! grep -q '^FAIL ' "$log"; then
    echo "FAIL $name (exit $status, see $log)"
  elif ! grep -qE '^(PASS|FAIL|KNOWN) |^cut .*: PASS$' "$log"; then
    echo "FAIL $name (no result lines, see $log)"
  fi
}
export -f run_suite
export out

{
  for script in dv/unit/*/run.sh; do
    [ -f "$script" ] && echo "unit-$(basename "$(dirname "$script")") bash $script"
  done
  echo "cut make -s -f dv/tb/cut_selftest/cut_selftest.mk cut-selftest"
  echo "model make -s model-selftest"
  echo "galois make -s galois"
  echo "top bash dv/scripts/run_tests.sh"
  echo "fault make -s fault-ci"
} | xargs -P "${SUITES:-4}" -L 1 bash -c 'run_suite "$@"' _ | bash scripts/known.sh
