#!/usr/bin/env bash
# ============================================================================
# run.sh : amb_xor_tree unit test in two- and four-state simulation
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/amb_xor_tree
mkdir -p "$out"
cd "$root" || exit 2

status=0

# Verilator run, with the build options and coverage file of the other units
name=amb_xor_tree_verilator
if ! command -v verilator >/dev/null; then
  echo "FAIL $name (verilator not found)"
  status=1
elif ! verilator --binary --timing --assert -Wno-fatal -j 2 \
    rtl/amb_xor_tree.sv dv/unit/amb_xor_tree/tb_amb_xor_tree.sv \
    ${AMB_UNIT_VFLAGS:-} --top-module tb_amb_xor_tree --Mdir "$out/obj" -o tb \
    >"$out/build.log" 2>&1; then
  echo "FAIL $name (build, see $out/build.log)"
  status=1
else
  coverage=()
  [ -n "${AMB_COVERAGE_DIR:-}" ] && coverage=(+verilator+coverage+file+"$AMB_COVERAGE_DIR/$name.dat")
  if "$out/obj/tb" "${coverage[@]}" >"$out/verilator.log" 2>&1 && grep -q "^PASS " "$out/verilator.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (see $out/verilator.log)"
    status=1
  fi
fi

# Icarus run, which shows an unknown parity that two-state simulation hides
name=amb_xor_tree_icarus
if ! command -v iverilog >/dev/null; then
  echo "FAIL $name (iverilog not found)"
  status=1
elif ! iverilog -g2012 -o "$out/tb.vvp" rtl/amb_xor_tree.sv dv/unit/amb_xor_tree/tb_amb_xor_tree.sv \
    >"$out/icarus_build.log" 2>&1; then
  echo "FAIL $name (build, see $out/icarus_build.log)"
  status=1
elif vvp -n "$out/tb.vvp" >"$out/icarus.log" 2>&1 && grep -q "^PASS " "$out/icarus.log"; then
  echo "PASS $name"
else
  echo "FAIL $name (see $out/icarus.log)"
  status=1
fi
exit $status
