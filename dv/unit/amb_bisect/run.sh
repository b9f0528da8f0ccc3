#!/usr/bin/env bash
# ============================================================================
# run.sh : amb_bisect unit test at three MISR widths
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/amb_bisect
mkdir -p "$out"
cd "$root" || exit 2

command -v verilator >/dev/null || { echo "FAIL amb_bisect (verilator not found)"; exit 1; }

# Coverage data of each run goes to AMB_COVERAGE_DIR when set
coverage_args() {
  [ -n "${AMB_COVERAGE_DIR:-}" ] && echo "+verilator+coverage+file+$AMB_COVERAGE_DIR/$1.dat"
}

status=0

# MISR_W SEED
for run in "64 1" "16 2" "128 3"; do
  set -- $run
  name=tb_amb_bisect_w$1
  dir=$out/$name
  mkdir -p "$dir"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal -j 2 -Irtl -Idv/unit \
      rtl/amb_pkg.sv rtl/amb_bisect.sv dv/unit/amb_bisect/tb_amb_bisect.sv \
      ${AMB_UNIT_VFLAGS:-} --top-module tb_amb_bisect -GMISR_W="$1" -GSEED="$2" \
      --Mdir "$dir/obj" -o tb >"$dir/build.log" 2>&1; then
    echo "FAIL $name (build, see $dir/build.log)"
    status=1
    continue
  fi
  # shellcheck disable=SC2046
  "$dir/obj/tb" $(coverage_args "$name") >"$dir/run.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS $name$" "$dir/run.log" && ! grep -q "Assertion failed" "$dir/run.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (exit $rc, see $dir/run.log)"
    status=1
  fi
done
exit $status
