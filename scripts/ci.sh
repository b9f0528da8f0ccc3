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
for step in lint elab test; do
  echo "== $step"
  bash "scripts/$step.sh" | tee -a "$summary"
done
echo "== mutants"
python3 scripts/mutants.py run | bash scripts/known.sh | tee -a "$summary"

passed=$(grep -c '^PASS ' "$summary")
failed=$(grep -c '^FAIL ' "$summary")
known=$(grep -c '^KNOWN ' "$summary")
echo "known issues still failing: $known (listed in dv/tests/known_issues.txt)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
