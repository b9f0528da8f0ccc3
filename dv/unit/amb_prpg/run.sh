#!/usr/bin/env bash
# ============================================================================
# run.sh : amb_prpg and amb_shape unit test at seven builds
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/amb_prpg
mkdir -p "$out"
cd "$root" || exit 2
. dv/unit/unit_build.sh

command -v verilator >/dev/null || { echo "FAIL amb_prpg (verilator not found)"; exit 1; }

# name           PRPG_W CHAINS CHANNELS GROUPS LAYOUT SESSIONS SEED
builds="
w64_c256         64     256    8        8      0      1500     11
w24_c8           24     8      8        8      0      3000     12
w24_c1024        24     1024   16       1      0      400      13
w128_c1024       128    1024   16       5      1      400      14
w128_c8          128    8      1        3      1      3000     15
w32_c128         32     128    16       4      0      1500     16
w24_c48          24     48     3        2      1      2000     17
"

run_build() {
  local name=$1 width=$2 chains=$3 channels=$4 groups=$5 layout=$6 sessions=$7 seed=$8
  unit_build "amb_prpg_$name" "$out/$name" 1200 - "" \
    --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 \
    --unroll-count 4 --unroll-stmts 8 \
    -Irtl -Idv/unit rtl/amb_pkg.sv rtl/amb_prpg.sv rtl/amb_shape.sv dv/unit/amb_prpg/tb_amb_prpg.sv \
    --top-module tb_amb_prpg -GPRPG_W="$width" -GCHAINS="$chains" -GCHANNELS="$channels" \
    -GGROUPS="$groups" -GLAYOUT="$layout" -GSESSIONS="$sessions" -GSEED="$seed"
}
export -f run_build
export out

count=$(echo "$builds" | grep -cv '^\s*$')
results=$(echo "$builds" | grep -v '^\s*$' |
  xargs -P "${JOBS:-$(nproc)}" -L 1 bash -c 'run_build "$@"' _ | sort)
unit_verdict amb_prpg "$count" "$results"
