#!/usr/bin/env bash
# Applies each mutant of table.tsv to its own copy of the repository and runs its catching test.
# These are deliberate test bugs. A mutant is killed when its test fails (the cycle watchdog
# counts); a build error or a wall-clock time-out is not a kill.
# usage: run.sh TEST...   (only rows whose catching test is listed are run, test by test in the
# order given, so that the rows of the slowest test start first)
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
work=${MUTANT_WORK:-$root/build/mutants}
# half the cores but at least two, so one mutant's run overlaps the next one's build, and the
# cores shared out among them for each build
jobs=${MUTANT_JOBS:-$(( $(nproc) / 2 > 2 ? $(nproc) / 2 : 2 ))}
build_jobs=$(( $(nproc) / jobs > 1 ? $(nproc) / jobs : 1 ))
mkdir -p "$work"
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}

# one mutant: copy, apply, run; prints one result line
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 waiver=$7
  local copy=$work/m$id indent
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")

  # edits above a drawn line move it: take the nearest line that still holds the drawn text
  line=$(awk -v want="$old" -v drawn="$line" '{ sub(/^[ \t]+/, "") } $0 == want {
      d = NR - drawn; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
      END { print best }' "$copy/$file")
  if [ -z "$line" ]; then
    echo "GONE m$id $file no longer holds: $old"
    return
  fi
  indent=$(sed -n "${line}p" "$copy/$file" | sed 's/\S.*//')
  NEW="$indent$new" LINE=$line perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW}\n" }' "$copy/$file"

  if make -C "$copy" -s "$test" BUILD="$copy/build" JOBS=$build_jobs COVERAGE=0 >"$copy.log" 2>&1; then
    if [ -n "$waiver" ]; then
      echo "WAIVED m$id ($file:$line): $waiver"
    else
      echo "SURVIVED m$id $test ($file:$line) $old -> $new"
    fi
  elif grep -q '(build)' "$copy.log"; then
    echo "ERROR m$id does not build ($file:$line)"
  elif grep -qE 'exit 124' "$copy.log"; then
    echo "ERROR m$id wall-clock time-out ($file:$line)"
  elif grep -q "^FAIL  $test " "$copy.log"; then
    echo "KILLED m$id by $test ($file:$line)"
  else
    echo "ERROR m$id stopped without a test result ($file:$line)"
  fi
  rm -rf "$copy/build"
}

# rows numbered in table order
rows=()
while IFS= read -r row; do
  [[ "$row" == \#* || -z "$row" ]] && continue
  rows+=("$row")
done <"$table"

: >"$work/results.txt"
for wanted in "$@"; do
  for index in "${!rows[@]}"; do
    IFS=$'\t' read -r file line old new test waiver <<<"${rows[$index]}"
    [ "$test" = "$wanted" ] || continue
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    run_one "$((index + 1))" "$file" "$line" "$old" "$new" "$test" "${waiver:-}" </dev/null \
      >>"$work/results.txt" &
  done
done
wait

sort -t m -k2 -n "$work/results.txt"
killed=$(grep -c '^KILLED' "$work/results.txt")
survived=$(grep -c '^SURVIVED' "$work/results.txt")
errors=$(grep -c '^ERROR' "$work/results.txt")
echo "mutants: $killed killed, $survived survived, $errors errors"
[ "$survived" -eq 0 ] && [ "$errors" -eq 0 ]
