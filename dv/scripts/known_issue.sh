#!/usr/bin/env bash
# usage: known_issue.sh NAME LOG [PATTERN]
# Exits 0 only when NAME is listed in dv/known_issues.txt and LOG fails exactly as listed: the
# first line matching PATTERN contains the listed text and LOG holds the listed number of such
# lines. Prints why a listed failure does not match. A listing whose text is "-" excuses nothing.
set -u
name=$1
log=$2
pattern=${3:-'^(FAIL|%Error|%Fatal)|Assertion failed|assertion failed'}
list="$(dirname "$0")/../known_issues.txt"

entry=$(grep -E "^${name}[[:space:]]*\|" "$list" 2>/dev/null | head -1)
[ -n "$entry" ] || exit 1

trim() { sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//'; }
text=$(cut -d'|' -f2 <<<"$entry" | trim)
count=$(cut -d'|' -f3 <<<"$entry" | trim)
if [ -z "$text" ] || [ "$text" = "-" ] || ! [[ "$count" =~ ^[0-9]+$ ]]; then
  echo "$name is listed without an expected failure, so no failure of it is excused"
  exit 1
fi

first=$(grep -m1 -E "$pattern" "$log" 2>/dev/null)
found=$(grep -cE "$pattern" "$log" 2>/dev/null)
if [ "$found" -eq "$count" ] && [ -n "$first" ] && grep -qF -- "$text" <<<"$first"; then
  exit 0
fi
echo "$name fails otherwise than listed: $found failing lines (listed $count), first: ${first:-none}"
echo "listed first line text: $text"
exit 1
