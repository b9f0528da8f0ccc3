#!/usr/bin/env bash
# ============================================================================
# run.sh : amb_hold unit test at four chain counts
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/amb_hold
mkdir -p "$out"
status=0

# chain count, seed and random sessions of each build
for run in "8 5 60" "13 17 60" "256 29 40" "1024 41 20"; do
  set -- $run
  name=amb_hold_c$1
  dir=$out/c$1
  log=$out/$name.log
  rm -rf "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal -j 2 -I"$root/rtl" \
      "$root/rtl/amb_pkg.sv" "$root/rtl/amb_hold.sv" "$root/dv/unit/amb_hold/amb_hold_tb.sv" \
      --top-module amb_hold_tb -GCHAINS="$1" -GSEED="$2" -GSESSIONS="$3" ${AMB_UNIT_VFLAGS:-} --Mdir "$dir" -o sim \
      >"$log" 2>&1; then
    echo "FAIL $name (build, see $log)"
    status=1
    continue
  fi
  "$dir/sim" ${AMB_COVERAGE_DIR:+"+verilator+coverage+file+$AMB_COVERAGE_DIR/$name.dat"} >>"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS $name\$" "$log" && ! grep -q "Assertion failed" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (exit $rc, see $log)"
    status=1
  fi
done
exit $status
