#!/usr/bin/env bash
# Draws mutant lines with shuf and picks each fault from a fixed operator list.
# These are deliberate test bugs: each row is applied to a copy of the RTL, never to the product.
# usage: draw.sh COUNT SEED FILE... >> table.tsv   (later draws only add rows)
set -euo pipefail
count=$1
seed=$2
shift 2

# fixed operator list, tried in this order on each drawn line
old_ops=('==' '!=' '&&' '||' '<=' '>=' ' < ' ' > ' "1'b1" "1'b0" ' + 1' ' - 1' '!')
new_ops=('!=' '==' '||' '&&' '<' '>' ' <= ' ' >= ' "1'b0" "1'b1" ' - 1' ' + 1' '')

candidates() {
  for file in "$@"; do
    grep -nE "==|!=|&&|\|\||<=|>=| < | > |1'b[01]| [+-] 1|!" "$file" |
      grep -vE '^[0-9]+:\s*(//|assert|cover|assume|\$)' |
      grep -vE 'always_ff|posedge|negedge' |
      sed "s|^|$file:|"
  done
}

# the test that covers each unit
test_of() {
  case $(basename "$1") in
    tsn_ingress* | tsn_parser* | tsn_stream_id*) echo unit-ingress ;;
    tsn_fwd*) echo unit-fwd ;;
    tsn_bufmgr*) echo unit-bufmgr ;;
    tsn_egress*) echo unit-egress ;;
    tsn_time* | tsn_csr* | tsn_safety*) echo unit-csr ;;
    *) case $1 in
      rtl/common/*) echo unit-common ;;
      rtl/port/*) echo unit-mac ;;
      *) echo top-smoke_10g ;;
    esac ;;
  esac
}

control() { grep -E 'if \(|case|state|valid|ready|_q <=|en\b'; }

all=$(candidates "$@")
half=$((count / 2))
{
  printf '%s\n' "$all" | control | shuf -n "$half" --random-source=<(yes "$seed")
  printf '%s\n' "$all" | grep -vxF -f <(printf '%s\n' "$all" | control) |
    shuf -n "$((count - half))" --random-source=<(yes "$seed")
} | while IFS= read -r hit; do
  file=${hit%%:*}
  rest=${hit#*:}
  line=${rest%%:*}
  text=${rest#*:}
  for index in "${!old_ops[@]}"; do
    old=${old_ops[$index]}
    new=${new_ops[$index]}
    if [ "$old" = '<=' ] && [[ "$text" =~ ^[[:space:]]*[A-Za-z_][A-Za-z0-9_.:\[\]]*[[:space:]]*\<= ]]; then
      continue
    fi
    if [[ "$text" == *"$old"* ]]; then
      mutated=${text/"$old"/"$new"}
      printf '%s\t%s\t%s\t%s\t%s\n' "$file" "$line" "$(echo "$text" | sed 's/^\s*//')" \
        "$(echo "$mutated" | sed 's/^\s*//')" "$(test_of "$file")"
      break
    fi
  done
done
