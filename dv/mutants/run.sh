#!/usr/bin/env bash
# Applies each mutant of table.tsv to its own copy of the repository and runs its catching test.
# These are deliberate test bugs. A mutant is killed when its test fails (the cycle watchdog
# counts); a build error or a wall-clock time-out is not a kill.
# usage: run.sh TEST...   (only rows whose catching test is listed are run)
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
work=$root/build/mutants
enabled=" $* "
mkdir -p "$work"
killed=0
survived=0
errors=0
id=0
while IFS=$'\t' read -r file line old new test waiver; do
  [[ "$file" == \#* || -z "$file" ]] && continue
  id=$((id + 1))
  [[ "$enabled" == *" $test "* ]] || continue
  copy=$work/m$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy") 2>/dev/null ||
    cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$copy/"
  # edits above a drawn line move it: take the nearest line that still holds the drawn text
  line=$(awk -v want="$old" -v drawn="$line" '{ sub(/^[ \t]+/, "") } $0 == want {
      d = NR - drawn; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
      END { print best }' "$copy/$file")
  if [ -z "$line" ]; then
    echo "GONE m$id $file no longer holds: $old"
    continue
  fi
  indent=$(sed -n "${line}p" "$copy/$file" | sed 's/\S.*//')
  NEW="$indent$new" LINE=$line perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW}\n" }' "$copy/$file"
  if ! make -C "$copy" -s "$test" BUILD="$copy/build" >"$copy.log" 2>&1; then
    if grep -q '(build)' "$copy.log"; then
      echo "ERROR m$id does not build ($file:$line)"
      errors=$((errors + 1))
    elif grep -qE 'timeout|exit 124' "$copy.log"; then
      echo "ERROR m$id wall-clock time-out ($file:$line)"
      errors=$((errors + 1))
    else
      echo "KILLED m$id by $test ($file:$line)"
      killed=$((killed + 1))
    fi
  elif [ -n "${waiver:-}" ]; then
    echo "WAIVED m$id ($file:$line): $waiver"
  else
    echo "SURVIVED m$id $test ($file:$line) $old -> $new"
    survived=$((survived + 1))
  fi
done <"$table"
echo "mutants: $killed killed, $survived survived, $errors errors"
[ "$survived" -eq 0 ] && [ "$errors" -eq 0 ]
