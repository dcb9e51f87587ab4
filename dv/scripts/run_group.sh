#!/usr/bin/env bash
# usage: run_group.sh PLAN DIR CMD...
# PLAN holds one line per test: its name, its limit of processor time and its own arguments.
set -u
plan=$1
dir=$2
shift 2
run="$(dirname "$0")/run_test.sh"
shared=$plan.shared
group=${plan%.plan}
status=0
mkdir -p "$dir"
: >"$shared"

# tests with arguments of their own run alone, the others share one bring-up
while read -r test limit args; do
  [ -n "$test" ] || continue
  if [ -n "$args" ]; then
    # shellcheck disable=SC2086
    TEST_TIMEOUT=$limit "$run" "top-$test" "$dir/$test.log" "$@" +test="$test" +out="$dir/$test" \
      $args || status=1
  else
    echo "$test $limit $dir/$test.log $dir/$test" >>"$shared"
  fi
done <"$plan"

[ -s "$shared" ] || exit $status

# the shared run is limited by the wall-clock limits of its tests
total=$(awk '{ s += 4 * $2 } END { print s + 1800 }' "$shared")
timeout "$total" "$@" +plan="$shared" +test="$(basename "$group")" +out="$group" >"$group.log" 2>&1

while read -r test limit log _; do
  result=$(grep -E "^$test " "$shared.results" 2>/dev/null | head -1)
  if [ -z "$result" ]; then
    # the bring-up or the shared run ended before the test started
    cp "$group.log" "$log"
    result="$test 1 0 0 -1"
  fi
  read -r _ code secs cpu bytes <<<"$result"
  if [ "$bytes" -gt 0 ]; then
    { head -c "$bytes" "$group.log"; cat "$log"; } >"$log.tmp" && mv "$log.tmp" "$log"
  fi
  TEST_TIMEOUT=$limit "$run" --result "$code" "$secs" "$cpu" "top-$test" "$log" || status=1
done <"$shared"
exit $status
