#!/usr/bin/env bash
# ============================================================================
# run.sh : amb_hold unit test at four chain counts
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/amb_hold
mkdir -p "$out"
status=0

# Coverage data of each run goes to AMB_COVERAGE_DIR when set
coverage_args() {
  [ -n "${AMB_COVERAGE_DIR:-}" ] && echo "+verilator+coverage+file+$AMB_COVERAGE_DIR/$1.dat"
}

# chain count, seed and random sessions of each build
for run in "8 5 60" "13 17 60" "256 29 40" "1024 41 20"; do
  set -- $run
  name=amb_hold_c$1
  dir=$out/c$1
  log=$out/$name.log
  rm -rf "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal -j 2 -I"$root/rtl" -I"$root/dv/unit" \
      "$root/rtl/amb_pkg.sv" "$root/rtl/amb_hold.sv" "$root/dv/unit/amb_hold/tb_amb_hold.sv" \
      ${AMB_UNIT_VFLAGS:-} --top-module tb_amb_hold -GCHAINS="$1" -GSEED="$2" -GSESSIONS="$3" --Mdir "$dir" -o sim \
      >"$log" 2>&1; then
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
