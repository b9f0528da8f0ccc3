#!/usr/bin/env bash
# ============================================================================
# ci.sh : lint, elaboration and tests with one closing count
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}
mkdir -p "$out"
cd "$root" || exit 2

summary="$out/ci-results.txt"
: >"$summary"
# A step that exits non-zero without a FAIL line of its own has crashed
run_step() {
  local name=$1; shift
  local log="$out/ci-$name.log"
  echo "== $name"
  "$@" | bash scripts/known.sh | tee "$log" | tee -a "$summary"
  local status=${PIPESTATUS[0]}
  if [ "$status" -ne 0 ] && ! grep -q '^FAIL ' "$log"; then
    echo "FAIL $name (exit $status)" | tee -a "$summary"
  fi
}

run_step lint bash scripts/lint.sh
run_step elab bash scripts/elab.sh
run_step test bash scripts/test.sh
run_step mutants python3 scripts/mutants.py run

passed=$(grep -c '^PASS ' "$summary")
failed=$(grep -c '^FAIL ' "$summary")
known=$(grep -c '^KNOWN ' "$summary")
echo "known issues still failing: $known (listed in dv/tests/known_issues.txt)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
