#!/usr/bin/env bash
# ============================================================================
# run.sh : amb_hs4 unit test at two synchronizer depths
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/amb_hs4
resets=${RESETS:-1500}
mkdir -p "$out"
cd "$root" || exit 2
. dv/unit/unit_build.sh

command -v verilator >/dev/null || { echo "FAIL amb_hs4 (verilator not found)"; exit 1; }

# name   ACK_SYNC
builds="
sync2    2
sync3    3
"
seeds="1 2 3 4"

run_build() {
  local name=$1 depth=$2
  unit_build "amb_hs4_$name" "$out/$name" 300 "$seeds" "%Error|ERROR" \
    --binary --timing --assert --timescale 1ps/1ps -Wno-fatal --no-sched-zero-delay -j 2 \
    -Irtl -Idv/unit rtl/amb_sync.sv rtl/amb_hs4.sv dv/unit/amb_hs4/tb_amb_hs4.sv \
    --top-module tb_amb_hs4 -GACK_SYNC="$depth" -GRESETS="$resets"
}
export -f run_build
export out resets seeds

results=$(echo "$builds" | grep -v '^\s*$' |
  xargs -P "${JOBS:-2}" -L 1 bash -c 'run_build "$@"' _ | sort)
unit_verdict amb_hs4 8 "$results"
