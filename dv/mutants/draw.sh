#!/usr/bin/env bash
# Draws mutant lines with shuf and picks each fault from a fixed operator list.
# These are deliberate test bugs: each row is applied to a copy of the RTL, never to the product.
# usage: draw.sh COUNT SEED FILE... >> table.tsv   (later draws only add rows)
set -euo pipefail
count=$1
seed=$2
shift 2

# fixed operator list, tried in this order on the part of a line after any assignment
old_ops=('==' '!=' '&&' '||' '<=' '>=' ' < ' ' > ' "1'b1" "1'b0" ' + 1' ' - 1' '!')
new_ops=('!=' '==' '||' '&&' '<' '>' ' <= ' ' >= ' "1'b0" "1'b1" ' - 1' ' + 1' '')

# the test that covers each unit
test_of() {
  case $(basename "$1") in
    tsn_counter* | tsn_stats* | tsn_ingress_counters* | tsn_egress_counters*) echo unit-counter ;;
    tsn_ingress* | tsn_parser* | tsn_stream_id*) echo unit-ingress ;;
    tsn_fwd*) echo unit-fwd ;;
    tsn_host*) echo unit-host ;;
    tsn_bufmgr*) echo unit-bufmgr ;;
    tsn_egress_permit* | tsn_egress_shaper* | tsn_egress_sched_cfg*) echo unit-sched ;;
    tsn_egress*) echo unit-egress ;;
    tsn_psfp*) echo unit-psfp ;;
    tsn_frer*) echo unit-frer ;;
    tsn_gate* | tsn_time_cycle*) echo unit-gate ;;
    tsn_time* | tsn_csr* | tsn_safety* | tsn_scrub*) echo unit-csr ;;
    *) case $1 in
      rtl/common/*) echo unit-common ;;
      rtl/port/*) echo unit-mac ;;
      *) echo top-smoke_10g ;;
    esac ;;
  esac
}

# a nonblocking assignment is not a comparison: split it off
split() {
  local text=$1 head
  head=${text%%<=*}
  if [[ "$text" == *"<="* && "$head" != *"("* && "$head" != *"assert"* ]]; then
    printf '%s\037%s' "$head<=" "${text#*<=}"
  else
    printf '\037%s' "$text"
  fi
}

mutate() {
  local text=$1 lhs body index
  IFS=$'\037' read -r lhs body <<<"$(split "$text")"
  for index in "${!old_ops[@]}"; do
    if [[ "$body" == *"${old_ops[$index]}"* ]]; then
      printf '%s' "$lhs${body/"${old_ops[$index]}"/"${new_ops[$index]}"}"
      return 0
    fi
  done
  return 1
}

candidates() {
  local file hit line text
  for file in "$@"; do
    grep -nE "==|!=|&&|\|\||<=|>=| < | > |1'b[01]| [+-] 1|!" "$file" |
      grep -vE '^[0-9]+:\s*(//|assert|cover|assume|\$)' |
      grep -vE 'always_ff|posedge|negedge|disable iff|\|->|\|=>|\$stable|\$past|^[0-9]+:\s*\)' |
      while IFS= read -r hit; do
        line=${hit%%:*}
        text=${hit#*:}
        mutate "$text" >/dev/null && printf '%s:%s:%s\n' "$file" "$line" "$text"
        true
      done
  done
}

control() { grep -E 'if \(|case|state|valid|ready|_q <=|en\b'; }

all=$(candidates "$@")
control_lines=$(printf '%s\n' "$all" | control)
half=$((count / 2))
{
  printf '%s\n' "$control_lines" | shuf -n "$half" --random-source=<(yes "$seed")
  printf '%s\n' "$all" | grep -vxF -f <(printf '%s\n' "$control_lines") |
    shuf -n "$((count - half))" --random-source=<(yes "$seed")
} | while IFS= read -r hit; do
  file=${hit%%:*}
  rest=${hit#*:}
  line=${rest%%:*}
  text=${rest#*:}
  printf '%s\t%s\t%s\t%s\t%s\n' "$file" "$line" "$(echo "$text" | sed 's/^\s*//')" \
    "$(mutate "$text" | sed 's/^\s*//')" "$(test_of "$file")"
done
