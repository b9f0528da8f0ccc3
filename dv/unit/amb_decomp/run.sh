#!/usr/bin/env bash
# ============================================================================
# run.sh : amb_decomp unit test at six builds
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/amb_decomp
mkdir -p "$out"
cd "$root" || exit 2

command -v verilator >/dev/null || { echo "FAIL amb_decomp (verilator not found)"; exit 1; }

# name           CHAINS PRPG_W CHANNELS SESSIONS SEED
builds="
c256_w64_ch8     256    64     8        400      41
c8_w24_ch1       8      24     1        300      42
c1024_w128_ch16  1024   128    16       300      43
c1024_w24_ch16   1024   24     16       300      44
c256_w64_ch16    256    64     16       400      45
c40_w32_ch2      40     32     2        400      46
"

run_build() {
  local name=$1 chains=$2 width=$3 channels=$4 sessions=$5 seed=$6
  local dir="$out/$name"
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 \
      -Irtl -Idv/unit rtl/amb_pkg.sv rtl/amb_decomp.sv dv/unit/amb_decomp/tb_amb_decomp.sv \
      --top-module tb_amb_decomp -GCHAINS="$chains" -GPRPG_W="$width" -GCHANNELS="$channels" \
      -GSESSIONS="$sessions" -GSEED="$seed" \
      ${AMB_UNIT_VFLAGS:-} --Mdir "$dir/obj" -o tb >"$dir/build.log" 2>&1; then
    echo "FAIL amb_decomp_$name (build, see $dir/build.log)"
    return
  fi

  # The shared package is linted on its own, any other warning fails the build
  if grep -E '^%Warning' "$dir/build.log" | grep -qv 'amb_pkg.sv'; then
    echo "FAIL amb_decomp_$name (warnings, see $dir/build.log)"
    return
  fi
  timeout 1200 "$dir/obj/tb" ${AMB_COVERAGE_DIR:+"+verilator+coverage+file+$AMB_COVERAGE_DIR/amb_decomp_$name.dat"} >"$dir/run.log" 2>&1
  local status=$?
  if [ $status -eq 0 ] && grep -q "^PASS " "$dir/run.log" &&
      ! grep -qE "ERROR|Assertion failed|failed" "$dir/run.log"; then
    echo "PASS amb_decomp_$name"
  else
    echo "FAIL amb_decomp_$name (exit $status, see $dir/run.log)"
  fi
}
export -f run_build
export out

results=$(echo "$builds" | grep -v '^\s*$' |
  xargs -P "$(nproc)" -L 1 bash -c 'run_build "$@"' _ | sort)
echo "$results"
if [ "$(echo "$results" | grep -c '^PASS ')" -eq 6 ]; then
  echo "PASS amb_decomp"
  exit 0
fi
echo "FAIL amb_decomp"
exit 1
