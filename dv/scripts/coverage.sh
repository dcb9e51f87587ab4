#!/usr/bin/env bash
# usage: coverage.sh DIR LIMIT
# Merges the coverage data of every test in DIR and reports line and branch coverage of the RTL
# files, less the exclusions of dv/coverage_exclusions.txt. Prints PASS when both reach LIMIT %.
set -euo pipefail
dir=$1
limit=$2
root=$(cd "$(dirname "$0")/../.." && pwd)
shopt -s nullglob
data=("$dir"/*.dat)
if [ ${#data[@]} -eq 0 ]; then
  echo "FAIL no coverage data in $dir"
  exit 1
fi
verilator_coverage --write-info "$dir/merged.info" "${data[@]}"

awk -v limit="$limit" -v tests="${#data[@]}" -v summary="$dir/summary.txt" '
  FNR == NR {
    if ($0 !~ /^#/ && NF > 0) { excluded[$1] = 1 }
    next
  }
  /^SF:/ {
    file = substr($0, 4)
    sub(".*/rtl/", "rtl/", file)
    keep = (file ~ /^rtl\//)
    for (pattern in excluded) {
      if (file ~ pattern) { keep = 0 }
    }
    next
  }
  !keep { next }
  /^DA:/ {
    split(substr($0, 4), field, ",")
    key = file ":" field[1]
    if (!(key in line_seen)) { line_seen[key] = 1; lines[file]++ }
    if (field[2] > 0 && !(key in line_hit)) { line_hit[key] = 1; hit_lines[file]++ }
  }
  /^BRDA:/ {
    split(substr($0, 6), field, ",")
    key = file ":" field[1] ":" field[2] ":" field[3]
    if (!(key in branch_seen)) { branch_seen[key] = 1; branches[file]++ }
    if (field[4] != "-" && field[4] > 0 && !(key in branch_hit)) {
      branch_hit[key] = 1
      hit_branches[file]++
    }
  }
  END {
    for (f in lines) {
      total_lines += lines[f]
      total_hit += hit_lines[f]
      total_branches += branches[f]
      total_branch_hit += hit_branches[f]
      printf "%-40s lines %5d/%-5d branches %5d/%-5d\n", f, hit_lines[f], lines[f],
          hit_branches[f], branches[f] | "sort > " summary
    }
    close("sort > " summary)
    if (total_lines == 0 || total_branches == 0) {
      print "FAIL no RTL lines or branches in the coverage data"
      exit 1
    }
    line_pct = 100 * total_hit / total_lines
    branch_pct = 100 * total_branch_hit / total_branches
    result = (line_pct >= limit && branch_pct >= limit) ? "PASS" : "FAIL"
    printf "%s lines %.1f%% (%d of %d), branches %.1f%% (%d of %d), %d tests, limit %d%%\n",
        result, line_pct, total_hit, total_lines, branch_pct, total_branch_hit, total_branches,
        tests, limit
  }
' "$root/dv/coverage_exclusions.txt" "$dir/merged.info"
