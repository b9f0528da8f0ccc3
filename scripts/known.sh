#!/usr/bin/env bash
# ============================================================================
# known.sh : matches a failed top-level run to its known issue
# ============================================================================
# Usage: known.sh [TEST BUILD SEED LOG STATUS]
#
# Exit status 0 when the run's log shows exactly the failure listed for it,
# 1 when the run is listed but its log shows anything else, 2 when the run
# is not listed and 3 when the list cannot be read. Without arguments only
# the list is checked.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
list=$root/dv/tests/known_issues.txt

entry='^([a-z0-9_]+)[[:space:]]+([a-z0-9_]+)[[:space:]]+([0-9]+)[[:space:]]+"([^"]+)"[[:space:]]+[^[:space:]]'

# Entries
if [ ! -r "$list" ]; then
  echo "known.sh: $list cannot be read" >&2
  exit 3
fi
failure=
number=0
while IFS= read -r line; do
  number=$((number + 1))
  [[ "$line" =~ ^[[:space:]]*(#|$) ]] && continue
  if ! [[ "$line" =~ $entry ]]; then
    echo "known.sh: line $number of $list is not: test build seed \"failure\" reason" >&2
    exit 3
  fi
  if [ $# -eq 5 ] && [ "${BASH_REMATCH[1]}" = "$1" ] && [ "${BASH_REMATCH[2]}" = "$2" ] &&
     [ "${BASH_REMATCH[3]}" = "$3" ]; then
    failure=${BASH_REMATCH[4]}
  fi
done < "$list"
[ $# -eq 0 ] && exit 0
if [ $# -ne 5 ]; then
  echo "usage: known.sh [TEST BUILD SEED LOG STATUS]" >&2
  exit 3
fi
test=$1 log=$4 status=$5
[ -n "$failure" ] || exit 2

# The test must have ended of itself, with its own FAIL line as the only
# verdict and no stop, crash, assertion or error left unprinted
[ "$status" = 0 ] && [ -r "$log" ] || exit 1
grep -qE '^(PASS|STOPPED) |%Error|%Fatal|Assertion failed|further errors not printed' "$log" && exit 1
[ "$(grep -c '^FAIL ' "$log")" -eq 1 ] || exit 1
[[ "$(grep '^FAIL ' "$log")" =~ ^FAIL\ $test\ \(([0-9]+)\ errors\)$ ]] || exit 1
counted=${BASH_REMATCH[1]}

# Every error line is the test's own and shows the listed failure
matched=0
while IFS= read -r line; do
  [[ "$line" =~ ^\[[0-9]+\]\ ERROR\ $test:\ (.*)$ ]] || exit 1
  [[ "${BASH_REMATCH[1]}" =~ ^($failure)$ ]] || exit 1
  matched=$((matched + 1))
done < <(grep -E 'ERROR' "$log")
[ "$matched" -gt 0 ] && [ "$matched" -eq "$counted" ]
