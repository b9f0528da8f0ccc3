#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys elaboration check of the default build
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/elab
mkdir -p "$out"
cd "$root" || exit 2
export TMPDIR=/tmp

macro=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/fakeram7_256x32.sv
[ -f "$macro" ] || { echo "FAIL elab: $macro not found"; exit 1; }
command -v yosys >/dev/null || { echo "FAIL elab: yosys not found"; exit 1; }

# Latches, loops, undriven and multiply driven nets all fail the check
if yosys -q -l "$out/elab.log" -p "
    read_verilog -sv -lib $macro
    read_slang -DSYNTHESIS -F rtl/amb.f --top amb_top
    hierarchy -check -top amb_top
    proc
    flatten
    opt_clean
    check -assert
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  " >/dev/null 2>&1; then
  echo "PASS elab-default"
else
  echo "FAIL elab-default (see $out/elab.log)"
fi
