#!/usr/bin/env bash
# ============================================================================
# run.sh : amb_seq unit test on five builds
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build}/amb_seq
mkdir -p "$out"
cd "$root" || exit 2

command -v verilator >/dev/null || { echo "FAIL amb_seq (verilator not found)"; exit 1; }

rtl="rtl/amb_pkg.sv rtl/amb_hs4.sv rtl/amb_seq_cmd.sv rtl/amb_seq_wait.sv rtl/amb_seq_check.sv rtl/amb_bisect.sv rtl/amb_seq_report.sv rtl/amb_seq_loop.sv rtl/amb_seq.sv"

# Build name, then parameter overrides. The runs take seconds and the builds
# minutes, so the C++ is compiled at -O0.
build() {
  local name=$1
  shift
  if ! verilator --binary --timing --assert -j 2 -Irtl -Idv/unit $rtl dv/unit/amb_seq/tb_amb_seq.sv \
      -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 \
      --top-module tb_amb_seq -Mdir "$out/obj_$name" "$@" ${AMB_UNIT_VFLAGS:-} >"$out/$name.build.log" 2>&1; then
    echo "FAIL amb_seq_$name (build, see $out/$name.build.log)"
    return 1
  fi
}

run_seeds() {
  local name=$1 seeds=$2
  for seed in $seeds; do
    local log="$out/$name.seed$seed.log"
    if bash "$root/scripts/limit.sh" 600 "$out/obj_$name/Vtb_amb_seq" +seed="$seed" +verilator+quiet ${AMB_COVERAGE_DIR:+"+verilator+coverage+file+$AMB_COVERAGE_DIR/amb_seq_$name.$seed.dat"} >"$log" 2>&1 &&
        grep -qx "PASS amb_seq" "$log" && ! grep -qE "ERROR|Assertion failed" "$log"; then
      echo "PASS amb_seq_${name}_s$seed"
    else
      echo "FAIL amb_seq_${name}_s$seed (see $log)"
    fi
  done
}

# Build name, seeds, then parameter overrides
run_build() {
  local name=$1 seeds=$2
  shift 2
  build "$name" "$@" && run_seeds "$name" "$seeds"
}

# The default build has two scan-enable stages, the others 0, 1 and 4. It
# is made first, which leaves Verilator's runtime library in the compiler
# cache, and then the other builds run side by side with its seeds.
# JOBS=1 runs the builds one after the other
side() {
  if [ "${JOBS:-5}" -gt 1 ]; then "$@" & else "$@"; fi
}

if build default >"$out/default.results"; then
  side run_seeds default "1 2 3" >>"$out/default.results"
fi
side run_build small "1 2" -GCHAINS=8 -GMAX_LEN=16 -GPRPG_W=24 -GMISR_W=16 -GGROUPS=1 \
  -GCHANNELS=1 -GSEEDS=1 -GINTERVALS=1 -GSE_PIPE=0 -GPHASES=1 -GPWR_LIMIT=1 > "$out/small.results"
side run_build large "1 2" -GCHAINS=1024 -GMAX_LEN=4096 -GPRPG_W=128 -GMISR_W=128 \
  -GCHANNELS=16 -GSEEDS=256 -GINTERVALS=256 -GSTORE_WORDS=4096 -GSE_PIPE=4 -GPHASES=8 > "$out/large.results"
side run_build pipe0 "1" -GSE_PIPE=0 > "$out/pipe0.results"
side run_build pipe1 "1 2" -GSE_PIPE=1 -GPWR_LIMIT=200 > "$out/pipe1.results"
wait

status=0
for name in default small large pipe0 pipe1; do
  cat "$out/$name.results"
  grep -q "^PASS " "$out/$name.results" || status=1
  grep -q "^FAIL " "$out/$name.results" && status=1
done
exit "$status"
