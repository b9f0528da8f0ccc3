#!/usr/bin/env bash
# ============================================================================
# run.sh : build and run the amb_misr unit test
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/amb_misr
mkdir -p "$out"
cd "$root" || exit 2

command -v verilator >/dev/null || { echo "FAIL amb_misr (verilator not found)"; exit 1; }

# MISR_W INTERVALS CHANNELS SEED
builds=(
  "64 64 8 21"
  "16 1 16 22"
  "128 256 16 23"
  "65 8 8 24"
  "17 5 16 25"
  "128 32 1 26"
  "64 16 1 28"
  "16 12 1 30"
)

run_one() {
  local misr=$1 intervals=$2 channels=$3 seed=$4
  local name="amb_misr_${misr}_${intervals}_${channels}"
  local dir="$out/$name"
  mkdir -p "$dir"
  # A run takes under two seconds and a build minutes, so the C++ is compiled
  # at -O0, a third of the build time of the default -Os
  if ! verilator --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -j 1 -Irtl -Idv/unit \
      -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 \
      -GMISR_W="$misr" -GINTERVALS="$intervals" -GCHANNELS="$channels" -GSEED="$seed" \
      --top-module tb_amb_misr ${AMB_UNIT_VFLAGS:-} -Mdir "$dir/obj" \
      rtl/amb_pkg.sv rtl/amb_misr.sv dv/unit/amb_misr/tb_amb_misr.sv >"$dir/build.log" 2>&1; then
    echo "FAIL $name (build, see $dir/build.log)"
    return
  fi
  if "$dir/obj/Vtb_amb_misr" ${AMB_COVERAGE_DIR:+"+verilator+coverage+file+$AMB_COVERAGE_DIR/$name.dat"} >"$dir/sim.log" 2>&1 && grep -q "^PASS $name" "$dir/sim.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (see $dir/sim.log)"
  fi
}

export -f run_one
export out
results=$(printf '%s\n' "${builds[@]}" | xargs -P "${TB_JOBS:-${JOBS:-4}}" -L 1 bash -c 'run_one "$@"' _)
echo "$results" | sort
if echo "$results" | grep -q "^FAIL"; then
  exit 1
fi
exit 0
