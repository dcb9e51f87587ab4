#!/usr/bin/env bash
# Proves the ts_preempt row of table.tsv equivalent: tsn_mm_rx against its mutant, with
# ts_preempt compared in cycles with ts_valid, by temporal induction in Yosys.
# usage: equiv_ts_preempt.sh [-negative]   (-negative compares ts_preempt in every cycle and
# must fail on it, to show that the proof sees the mutant)
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/mutants/equiv_ts_preempt
mkdir -p "$work"
cd "$root"

old="ts_preempt <= 1'b0;"
new="ts_preempt <= 1'b1;"
grep -qF "$old	$new	unit-mac" dv/mutants/table.tsv
OLD=$old NEW=$new perl -pe 's/^module tsn_mm_rx \(/module tsn_mm_rx_mutant (/;
    s/^(\s*)\Q$ENV{OLD}\E$/$1$ENV{NEW}/' rtl/port/tsn_mm_rx.sv >"$work/tsn_mm_rx.sv"
[ "$(diff rtl/port/tsn_mm_rx.sv "$work/tsn_mm_rx.sv" | grep -c '^>')" -eq 2 ]
sed 's/^module tsn_mm_rx_ts_view /module tsn_mm_rx_ts_view_mutant /; s/^  tsn_mm_rx u_mm_rx/  tsn_mm_rx_mutant u_mm_rx/' \
  dv/mutants/equiv_ts_preempt_view.sv >"$work/view.sv"

script=dv/mutants/equiv_ts_preempt.ys
if [ "${1:-}" = "-negative" ]; then
  : >"$work/empty.blacklist"
  sed "s#assign ts_preempt_seen = ts_valid && ts_preempt;#assign ts_preempt_seen = ts_preempt;#" \
    dv/mutants/equiv_ts_preempt_view.sv >"$work/view_gold.sv"
  sed -i 's#assign ts_preempt_seen = ts_valid && ts_preempt;#assign ts_preempt_seen = ts_preempt;#' "$work/view.sv"
  sed "s#dv/mutants/equiv_ts_preempt_view.sv#build/mutants/equiv_ts_preempt/view_gold.sv#;
       s#dv/mutants/equiv_ts_preempt.blacklist#build/mutants/equiv_ts_preempt/empty.blacklist#" \
    "$script" >"$work/negative.ys"
  script=$work/negative.ys
fi
if yosys -q -l "$work/equiv.log" "$script" >/dev/null 2>&1; then
  result=proven
else
  result=unproven
fi
grep -E 'Unproven|Equivalence successfully proven' "$work/equiv.log" || true
echo "$result"
if [ "${1:-}" = "-negative" ]; then
  [ "$result" = unproven ]
else
  [ "$result" = proven ]
fi
