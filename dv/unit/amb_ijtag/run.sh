#!/usr/bin/env bash
# ============================================================================
# run.sh : amb_ijtag unit test at the TCK limits
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/amb_ijtag
scans=${SCANS:-400}
mkdir -p "$out"
cd "$root" || exit 2

command -v verilator >/dev/null || { echo "FAIL amb_ijtag (verilator not found)"; exit 1; }

# name      TCK_HIGH TCK_LOW AFTER_BITS
builds="
rise        2        2       2
fall        4        2       0
"
seeds="1 2 3"

run_build() {
  local name=$1 high=$2 low=$3 after=$4
  local dir="$out/$name"
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert --timescale 1ps/1ps -Wno-fatal --no-sched-zero-delay -j 2 \
      -Irtl -Idv/unit rtl/amb_pkg.sv rtl/amb_sync.sv rtl/amb_ijtag.sv dv/unit/amb_ijtag/tb_amb_ijtag.sv \
      --top-module tb_amb_ijtag -GTCK_HIGH="$high" -GTCK_LOW="$low" -GAFTER_BITS="$after" \
      -GSCANS="$scans" ${AMB_UNIT_VFLAGS:-} --Mdir "$dir/obj" -o tb >"$dir/build.log" 2>&1; then
    echo "FAIL amb_ijtag_$name (build, see $dir/build.log)"
    return
  fi

  # The shared package is linted on its own, any other warning fails the build
  if grep -E '^%Warning' "$dir/build.log" | grep -qv 'amb_pkg.sv'; then
    echo "FAIL amb_ijtag_$name (warnings, see $dir/build.log)"
    return
  fi
  for seed in $seeds; do
    timeout 600 "$dir/obj/tb" +verilator+seed+"$seed" ${AMB_COVERAGE_DIR:+"+verilator+coverage+file+$AMB_COVERAGE_DIR/amb_ijtag_$name.$seed.dat"} >"$dir/run_$seed.log" 2>&1
    local status=$?
    if [ $status -eq 0 ] && grep -q "^PASS " "$dir/run_$seed.log"; then
      echo "PASS amb_ijtag_${name}_$seed"
    else
      echo "FAIL amb_ijtag_${name}_$seed (exit $status, see $dir/run_$seed.log)"
    fi
  done
}
export -f run_build
export out scans seeds

results=$(echo "$builds" | grep -v '^\s*$' |
  xargs -P 2 -L 1 bash -c 'run_build "$@"' _ | sort)
echo "$results"
if [ "$(echo "$results" | grep -c '^PASS ')" -eq 6 ]; then
  echo "PASS amb_ijtag"
  exit 0
fi
echo "FAIL amb_ijtag"
exit 1
