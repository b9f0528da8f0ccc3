#!/usr/bin/env bash
# ============================================================================
# run.sh : power scheduler unit test at three sizes
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${BUILD_DIR:-$root/build}/sched
cycles=${CYCLES:-40000}
seeds=${SEEDS:-1 2}
mkdir -p "$out"
cd "$root" || exit 2
. dv/unit/unit_build.sh

command -v verilator >/dev/null || { echo "FAIL sched (verilator not found)"; exit 1; }

# name  TILES  COST_LIMIT  SYNC_STAGES
builds="
t2      2      100         3
t8      8      200         2
t32     32     250         2
"

sources="rtl/amb_pkg.sv rtl/amb_sched_pkg.sv rtl/amb_sync.sv rtl/amb_sched_rr.sv rtl/amb_sched_core.sv
rtl/amb_sched_regs.sv rtl/amb_sched.sv rtl/amb_sched.vlt dv/sched/amb_sched_model.sv
dv/sched/amb_sched_requester.sv dv/sched/tb_amb_sched.sv"

run_build() {
  local name=$1 tiles=$2 limit=$3 stages=$4
  # shellcheck disable=SC2086
  unit_build "sched_$name" "$out/$name" 900 "$seeds" "Assertion failed|%Error" \
    ${AMB_COVERAGE_DIR:+--coverage-toggle} \
    --binary --timing --assert --timescale 1ps/1ps -Wno-fatal --no-sched-zero-delay -j 2 \
    -Irtl -Idv/unit $sources --top-module tb_amb_sched \
    -GTILES="$tiles" -GCOST_LIMIT="$limit" -GSYNC_STAGES="$stages" -GCYCLES="$cycles"
}
export -f run_build
export out cycles seeds sources

results=$(echo "$builds" | grep -v '^\s*$' |
  xargs -P 2 -L 1 bash -c 'run_build "$@"' _ | sort)
runs=$(( $(echo "$builds" | grep -cv '^\s*$') * $(echo "$seeds" | wc -w) ))
unit_verdict sched "$runs" "$results"
