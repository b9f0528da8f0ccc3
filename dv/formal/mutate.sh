#!/usr/bin/env bash
# ============================================================================
# mutate.sh : each proof against a copy with one broken RTL line
# ============================================================================
# usage: mutate.sh <table>
# rows: unit, property, file, occurrence, old text, new text, BMC depth
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$1
base=${BUILD_DIR:?BUILD_DIR is not set}/formal/mutants
status=0
row=0

while IFS=$'\t' read -r unit property file occurrence old new depth; do
  case "$unit" in '' | '#'*) continue ;; esac
  row=$((row + 1))
  copy=$base/m$row
  rm -rf "$copy"
  mkdir -p "$copy/dv"
  cp -r "$root/rtl" "$copy/rtl"
  cp -r "$root/dv/formal" "$copy/dv/formal"

  # The old text must occur at least occurrence times in the file
  if ! python3 - "$copy/$file" "$occurrence" "$old" "$new" <<'PY'; then
import sys
path, occurrence, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read()
at = -1
for _ in range(occurrence):
    at = text.find(old, at + 1)
    if at < 0:
        sys.exit(1)
open(path, "w").write(text[:at] + new + text[at + len(old):])
PY
    echo "FAIL mutant-m$row $unit-$property (text not found in $file)"
    status=1
    continue
  fi

  # A proof by induction carries step assertions that a broken line trips
  # first, so its row names a BMC depth at which the property alone fails
  if [ -n "${depth:-}" ]; then
    python3 - "$copy/dv/formal/$unit.sby" "$depth" <<'PY'
import sys
path, depth = sys.argv[1], sys.argv[2]
section = ""
lines = []
for line in open(path).read().split("\n"):
    if line.startswith("["):
        section = line
        lines.append(line)
        if section == "[engines]":
            lines.append("smtbmc yices")
        continue
    if section == "[engines]" and line.strip():
        continue
    if section == "[options]" and "depth" in line:
        continue
    if section == "[options]" and line.strip() == "mode prove":
        line = "mode bmc\ndepth " + depth
    lines.append(line.replace("-DSYNTHESIS", "-DSYNTHESIS -DFORMAL_NO_STEPS"))
open(path, "w").write("\n".join(lines))
PY
  fi

  line=$(FORMAL_TAG=mutants/m$row bash "$root/dv/formal/prove.sh" "$unit" "$property" "$copy")
  failed=$(grep -o 'failed assertion [^ ]*' "$base/m$row/$unit-$property.log" | head -1 | sed 's/.*\.//')
  case "$line" in
    "FAIL formal-$unit-$property (counterexample"*)
      echo "PASS mutant-m$row $unit-$property (killed by $failed)" ;;
    *) echo "FAIL mutant-m$row $unit-$property (not killed: $line)"; status=1 ;;
  esac
done <"$table"
exit $status
