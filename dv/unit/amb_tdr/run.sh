#!/usr/bin/env bash
# ============================================================================
# run.sh : amb_tdr unit test at two TCK ratios
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/amb_tdr
scans=${SCANS:-600}
mkdir -p "$out"
cd "$root" || exit 2

command -v verilator >/dev/null || { echo "FAIL amb_tdr (verilator not found)"; exit 1; }

# name   TCK_DIV
builds="
div8     8
div16    16
"
seeds="1 2 3"

run_build() {
  local name=$1 divider=$2
  local dir="$out/$name"
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert --timescale 1ps/1ps -Wno-fatal --no-sched-zero-delay -j 2 \
      -Irtl -Idv/unit rtl/amb_pkg.sv rtl/amb_sync.sv rtl/amb_tdr.sv dv/unit/amb_tdr/tb_amb_tdr.sv \
      --top-module tb_amb_tdr -GTCK_DIV="$divider" -GSCANS="$scans" \
      ${AMB_UNIT_VFLAGS:-} --Mdir "$dir/obj" -o tb >"$dir/build.log" 2>&1; then
    echo "FAIL amb_tdr_$name (build, see $dir/build.log)"
    return
  fi

  # The shared package is linted on its own, any other warning fails the build
  if grep -E '^%Warning' "$dir/build.log" | grep -qv 'amb_pkg.sv'; then
    echo "FAIL amb_tdr_$name (warnings, see $dir/build.log)"
    return
  fi
  for seed in $seeds; do
    timeout 600 "$dir/obj/tb" +verilator+seed+"$seed" ${AMB_COVERAGE_DIR:+"+verilator+coverage+file+$AMB_COVERAGE_DIR/amb_tdr_$name.$seed.dat"} >"$dir/run_$seed.log" 2>&1
    local status=$?
    if [ $status -eq 0 ] && grep -q "^PASS " "$dir/run_$seed.log"; then
      echo "PASS amb_tdr_${name}_$seed"
    else
      echo "FAIL amb_tdr_${name}_$seed (exit $status, see $dir/run_$seed.log)"
    fi
  done
}
export -f run_build
export out scans seeds

results=$(echo "$builds" | grep -v '^\s*$' |
  xargs -P 2 -L 1 bash -c 'run_build "$@"' _ | sort)
echo "$results"
if [ "$(echo "$results" | grep -c '^PASS ')" -eq 6 ]; then
  echo "PASS amb_tdr"
  exit 0
fi
echo "FAIL amb_tdr"
exit 1
