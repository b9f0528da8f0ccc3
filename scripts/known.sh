#!/usr/bin/env bash
# ============================================================================
# known.sh : reports failures listed as known issues as KNOWN
# ============================================================================
# The first word of each line of the list is a test-name prefix. A listed
# failure still prints, as KNOWN, so it is never hidden.
root=$(cd "$(dirname "$0")/.." && pwd)
list=$root/dv/tests/known_issues.txt
prefixes=()
[ -f "$list" ] && mapfile -t prefixes < <(grep -v '^\s*#' "$list" | awk 'NF {print $1}')
while IFS= read -r line; do
  for prefix in "${prefixes[@]}"; do
    if [[ "$line" == "FAIL $prefix"* ]]; then
      line="KNOWN ${line#FAIL }"
      break
    fi
  done
  echo "$line"
done
