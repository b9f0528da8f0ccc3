#!/usr/bin/env bash
# ============================================================================
# run.sh : amb_bisect unit test at three MISR widths
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/amb_bisect
mkdir -p "$out"
cd "$root" || exit 2
. dv/unit/unit_build.sh

command -v verilator >/dev/null || { echo "FAIL amb_bisect (verilator not found)"; exit 1; }

# MISR_W SEED
builds="
64       1
16       2
128      3
"

run_build() {
  local width=$1 seed=$2
  local name=tb_amb_bisect_w$width
  local result
  result=$(unit_build "$name" "$out/$name" 600 - "Assertion failed" \
    --binary --timing --assert -Wno-fatal -j 2 -Irtl -Idv/unit \
    rtl/amb_pkg.sv rtl/amb_bisect.sv dv/unit/amb_bisect/tb_amb_bisect.sv \
    --top-module tb_amb_bisect -GMISR_W="$width" -GSEED="$seed")

  # The PASS line must name the width of this build
  if [ "$result" = "PASS $name" ] && ! grep -q "^PASS $name\$" "$out/$name/run.log"; then
    result="FAIL $name (no line PASS $name, see $out/$name/run.log)"
  fi
  echo "$result"
}
export -f run_build
export out

count=$(echo "$builds" | grep -cv '^\s*$')
results=$(echo "$builds" | grep -v '^\s*$' |
  xargs -P "${JOBS:-$(nproc)}" -L 1 bash -c 'run_build "$@"' _ | sort)
unit_verdict amb_bisect "$count" "$results"
