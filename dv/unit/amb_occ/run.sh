#!/usr/bin/env bash
# ============================================================================
# run.sh : amb_occ unit test over group counts and SE_PIPE
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/amb_occ
mkdir -p "$out"
status=0

# Coverage data of each run goes to AMB_COVERAGE_DIR when set
coverage_args() {
  [ -n "${AMB_COVERAGE_DIR:-}" ] && echo "+verilator+coverage+file+$AMB_COVERAGE_DIR/$1.dat"
}

# group count, SE_PIPE and seed of each build
for run in "1 0 11" "3 2 23" "8 4 37" "3 1 44" "8 0 53" "2 2 67"; do
  set -- $run
  name=amb_occ_g$1_p$2
  dir=$out/g$1_p$2
  log=$out/$name.log
  rm -rf "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal -j 2 -I"$root/rtl" -I"$root/dv/unit" \
      "$root/rtl/amb_pkg.sv" "$root/rtl/amb_occ.sv" "$root/dv/unit/amb_occ/tb_amb_occ.sv" \
      ${AMB_UNIT_VFLAGS:-} --top-module tb_amb_occ -GGROUPS="$1" -GSE_PIPE="$2" -GSEED="$3" \
      --Mdir "$dir" -o sim >"$log" 2>&1; then
    echo "FAIL $name (build, see $log)"
    status=1
    continue
  fi
  "$dir/sim" $(coverage_args "$name") >>"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS $name\$" "$log" && ! grep -q "Assertion failed" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (exit $rc, see $log)"
    status=1
  fi
done
exit $status
