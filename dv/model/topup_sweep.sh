#!/usr/bin/env bash
# ============================================================================
# topup_sweep.sh : top-up encoding rate over the parameter range
# ============================================================================
# usage: topup_sweep.sh full|ci SWEEP_BINARY SHORT_CUBES LONG_CUBES JOBS OUT_DIR
set -u

set_name=$1
binary=$2
short_cubes=$3
long_cubes=$4
jobs=$5
out=$6

[ -x "$binary" ] || { echo "FAIL top-up sweep: $binary not built"; exit 1; }
mkdir -p "$out"
rows=$out/rows_$set_name.txt
results=$out/results_$set_name.txt
: > "$rows"
: > "$results"

# ----------------------------------------------------------------------------
# Rows, CHAINS:PRPG_W:CHANNELS:C:L
# ----------------------------------------------------------------------------

# C runs over 1, 4, 8 and 16 up to the channel limit PRPG_W - 16. Each C is
# run on a build with exactly C channels and on the build with the most,
# because fewer active channels than injectors use a prefix of the cells.
add_rows() {
  local chains=$1 width=$2 length=$3 limit active
  limit=$(( width - 16 < 16 ? width - 16 : 16 ))
  for active in 1 4 8 16; do
    (( active > limit )) && continue
    echo "$chains:$width:$active:$active:$length" >> "$rows"
    (( active < limit )) && echo "$chains:$width:16:$active:$length" >> "$rows"
  done
}

# Every C from 1 up to the channel limit on one build
add_every_c() {
  local chains=$1 width=$2 channels=$3 length=$4 limit active
  limit=$(( width - 16 < channels ? width - 16 : channels ))
  for (( active = 1; active <= limit; active++ )); do
    echo "$chains:$width:$channels:$active:$length" >> "$rows"
  done
}

case $set_name in
  full)
    # the longest loads first, so the slowest rows start early
    cat >> "$rows" <<'EOF'
1024:24:8:8:4096
1024:32:16:16:4096
1024:64:16:16:4096
1024:128:16:16:4096
1024:24:8:1:4096
1024:128:16:1:4096
256:64:8:8:4096
8:24:8:8:4096
8:24:1:1:4096
8:32:16:16:4096
8:128:16:16:4096
8:128:16:1:4096
EOF
    for length in 512 64 16; do
      for chains in 1024 256 64 8; do
        for width in 24 32 64 128; do add_rows "$chains" "$width" "$length"; done
      done
    done

    # Every C on short loads, among them builds with no upper cell (SEP = 0)
    # and with one (SEP = 1)
    for length in 32 16; do
      for build in 8:24:8 48:24:8 128:32:16 240:40:16 128:64:16 768:64:16 8:128:16 256:128:16 \
                   1024:128:16; do
        add_every_c ${build//:/ } "$length"
      done
    done

    # channel counts that are not powers of two
    cat >> "$rows" <<'EOF'
128:64:3:3:16
256:128:3:3:16
64:128:16:3:16
128:128:16:3:32
256:128:5:5:16
256:128:6:6:16
256:128:16:5:16
EOF
    ;;
  ci)
    # the builds that missed the target before odd chains integrated or
    # before the injectors were spaced for C, builds without upper cells,
    # the corners at L = 16 and 4,096, and the default build
    cat >> "$rows" <<'EOF'
1024:24:8:8:4096
1024:32:16:16:4096
8:24:1:1:4096
1024:32:16:16:64
64:128:8:8:16
1024:24:8:8:16
1024:128:16:16:16
8:24:8:8:16
8:128:16:16:16
8:128:16:1:16
256:64:8:8:512
256:64:8:8:16
256:64:16:4:64
128:64:3:3:16
256:128:3:3:16
64:128:16:3:16
256:128:16:5:16
128:32:16:13:16
240:40:16:11:32
768:64:16:7:32
48:24:8:5:16
EOF
    ;;
  *)
    echo "FAIL top-up sweep: unknown row set $set_name"
    exit 1
    ;;
esac

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

# Rows up to L = 64 are cheap, so they draw more cubes
start=$(date +%s)
awk -F: -v short="$short_cubes" -v long="$long_cubes" '{ print $0, ($5 <= 64 ? short : long) }' "$rows" |
  xargs -P "$jobs" -L 1 sh -c "timeout 1200 '$binary' \"\$0\" \"\$1\" >> '$results' 2>&1 || true"
elapsed=$(( $(date +%s) - start ))

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

awk -v rows="$rows" -v elapsed="$elapsed" -v jobs="$jobs" -v short="$short_cubes" -v long="$long_cubes" '
  function key(line,   f) {
    split(line, f, /[ =]/)
    return f[3] ":" f[5] ":" f[7] ":" f[9] ":" f[11]
  }
  /^(PASS|FAIL) CHAINS=/ { line[key($0)] = $0; next }
  { print "FAIL unparsed line: " $0; bad++ }
  END {
    while ((getline row < rows) > 0) {
      total++
      if (!(row in line)) { print "FAIL " row ": no result"; bad++; continue }
      print line[row]
      if (line[row] ~ /^FAIL/) failed++
      split(line[row], f, / /)
      for (i in f) if (f[i] ~ /%$/) { value = f[i] + 0 }
      if (worst == "" || value < low) { low = value; worst = line[row] }
    }
    printf "worst row: %s\n", worst
    printf "%d rows (%d cubes up to L = 64, %d above), %d failed, %d missing or unparsed, %d s with %d jobs\n",
           total, short, long, failed, bad, elapsed, jobs
    exit (total == 0 || failed > 0 || bad > 0) ? 1 : 0
  }' "$results"
