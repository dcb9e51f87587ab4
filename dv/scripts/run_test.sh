#!/usr/bin/env bash
# usage: run_test.sh NAME LOG CMD...
#        run_test.sh --result STATUS WALL CPU NAME LOG   (judges a run made elsewhere)
# A test passes when its log holds exactly one PASS line and no FAIL, %Error or assertion line.
# A test listed in dv/known_issues.txt does not fail the suite while it fails exactly as its line
# says (known_issue.sh); any other failure of it fails. A run that reaches its limit of processor time (TEST_TIMEOUT seconds, 480 by default) or of wall-clock time
# (four times as long) fails, also when the test is listed. The limit is on processor time, so
# that a loaded machine does not stop a test that would pass, while a hung simulation still ends
# at the same cost.
set -u
limit=${TEST_TIMEOUT:-480}
wall=$((4 * limit))
if [ "$1" = "--result" ]; then
  status=$2
  secs=$3
  cpu=$4
  name=$5
  log=$6
else
  name=$1
  log=$2
  shift 2
  mkdir -p "$(dirname "$log")"
  start=$(date +%s)
  cpu_file=$(mktemp)
  TIMEFORMAT='%U %S'
  { time (ulimit -t "$limit" && timeout "$wall" "$@" >"$log" 2>&1); } 2>"$cpu_file"
  status=$?
  secs=$(( $(date +%s) - start ))

  # user and system time of the run
  cpu=$(awk 'END { printf "%.0f", $1 + $2 }' "$cpu_file")
  rm -f "$cpu_file"
fi

# the simulated time of Verilator's report
simulated=$(grep -oE 'finish at [0-9.]+ ?[munpf]?s' "$log" | tail -1 | sed -E 's/finish at //; s/([0-9])([munpf]?s)$/\1 \2/')
figures="${secs}s wall, ${cpu}s cpu, ${simulated:-no} simulated"

passes=$(grep -c '^PASS' "$log")
fails=$(grep -cE '^(FAIL|%Error|%Fatal)|Assertion failed|assertion failed' "$log")
known=0
if grep -qE "^${name}[[:space:]]*\|" "$(dirname "$0")/../known_issues.txt" 2>/dev/null; then
  known=1
fi
if [ "$status" -eq 0 ] && [ "$passes" -eq 1 ] && [ "$fails" -eq 0 ]; then
  [ "$known" -eq 1 ] && echo "NOTE  $name passes but is listed as a known issue"
  echo "PASS  $name ($figures)"
  exit 0
fi
grep -E '^(FAIL|%Error|%Fatal)|ssertion' "$log" | head -5
limited=0
if [ "$status" -eq 124 ]; then
  echo "$name reached its wall-clock limit of ${wall}s"
  limited=1
elif [ "$status" -eq 152 ] || [ "$status" -eq 137 ]; then
  echo "$name reached its processor time limit of ${limit}s"
  limited=1
fi
if [ "$known" -eq 1 ] && [ "$limited" -eq 0 ] && "$(dirname "$0")/known_issue.sh" "$name" "$log"; then
  echo "KNOWN $name fails (listed in dv/known_issues.txt, $figures, exit $status)"
  exit 0
fi
echo "FAIL  $name ($figures, exit $status, log $log)"
exit 1
