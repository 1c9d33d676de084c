#!/usr/bin/env bash
# usage: dv/mutants/draw.sh -t test -k control|data [-n count] [-s seed] rtl/file.sv...
set -euo pipefail

cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
count=1
seed=bodmin-ht
test=""
kind=""

while getopts "n:k:t:s:" option; do
  case $option in
    n) count=$OPTARG ;;
    k) kind=$OPTARG ;;
    t) test=$OPTARG ;;
    s) seed=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

if [[ -z "$test" || ! "$kind" =~ ^(control|data)$ || $# == 0 ]]; then
  echo "usage: $0 -t test -k control|data [-n count] [-s seed] rtl/file.sv..." >&2
  exit 2
fi

# candidate lines: file, line, kind, operators that apply, in a fixed order
candidates() {
  awk '
    BEGIN {
      declaration = "^(logic|wire|reg|bit|int|integer|input|output|inout|parameter|localparam|" \
        "typedef|module|endmodule|import|genvar|package|endpackage|function|endfunction|" \
        "task|endtask|struct|enum|[a-z_]+_[te])([^a-z_0-9]|$)"
      control = "valid|start|enable|_en[^a-z]|we_|re_|req|state|count|flush|rst|ptr|sel|full|" \
        "empty|last|done|lock|parity|index|slot|cycle|window|timer|ready|ack"
    }
    FILENAME == table {
      split($0, field, "\t")
      taken[field[2] ":" field[3]] = 1
      next
    }
    # macro mapping, never simulated
    /^`ifdef BHT_SRAM_MACROS/ { macros = 1 }
    /^`(else|endif)/ { macros = 0 }
    macros { next }
    {
      code = $0
      sub(/\/\/.*/, "", code)
      sub(/^[ \t]+/, "", code)
      sub(/[ \t]+$/, "", code)
      if (code == "" || code ~ /^[`}\)]/ || code ~ declaration || $0 ~ /\t/) next
      if ((FILENAME ":" FNR) in taken) next
      ops = ""
      if (index(code, " == ")) ops = ops " eq"
      if (index(code, " != ")) ops = ops " ne"
      if (index(code, " < ")) ops = ops " lt"
      if (index(code, " > ")) ops = ops " gt"
      if (index(code, " >= ")) ops = ops " ge"
      if (index(code, " + ")) ops = ops " add"
      if (index(code, " - ")) ops = ops " sub"
      if (index(code, " & ")) ops = ops " and"
      if (index(code, " | ")) ops = ops " or"
      if (index(code, " && ")) ops = ops " land"
      if (index(code, " || ")) ops = ops " lor"
      if (index(code, "~")) ops = ops " inv"
      if (code ~ /![^=]/) ops = ops " not"
      if (index(code, "1'\''b1")) ops = ops " one"
      if (index(code, "1'\''b0")) ops = ops " zero"
      if (index(code, "[0]")) ops = ops " index0"
      if (index(code, "[1]")) ops = ops " index1"
      if (ops == "") next
      print FILENAME "\t" FNR "\t" (code ~ control ? "control" : "data") "\t" substr(ops, 2)
    }' table="$table" "$table" "$@"
}

# apply one operator to the first place it fits
mutate() {
  awk -v op="$1" '{
    text = $0
    sub(/^[ \t]+/, "", text)
    if (op == "eq") sub(/ == /, " != ", text)
    else if (op == "ne") sub(/ != /, " == ", text)
    else if (op == "lt") sub(/ < /, " <= ", text)
    else if (op == "gt") sub(/ > /, " >= ", text)
    else if (op == "ge") sub(/ >= /, " > ", text)
    else if (op == "add") sub(/ \+ /, " - ", text)
    else if (op == "sub") sub(/ - /, " + ", text)
    else if (op == "and") sub(/ & /, " | ", text)
    else if (op == "or") sub(/ \| /, " \\& ", text)
    else if (op == "land") sub(/ && /, " || ", text)
    else if (op == "lor") sub(/ \|\| /, " \\&\\& ", text)
    else if (op == "inv") sub(/~/, "", text)
    else if (op == "not") { match(text, /![^=]/); text = substr(text, 1, RSTART - 1) substr(text, RSTART + 1) }
    else if (op == "one") sub(/1'\''b1/, "1'\''b0", text)
    else if (op == "zero") sub(/1'\''b0/, "1'\''b1", text)
    else if (op == "index0") sub(/\[0\]/, "[1]", text)
    else if (op == "index1") sub(/\[1\]/, "[0]", text)
    print text
  }'
}

next_id=$(awk -F '\t' 'NR > 2 { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")

candidates "$@" | awk -F '\t' -v kind="$kind" '$3 == kind' \
  | shuf -n "$count" --random-source=<(yes "$seed") \
  | while IFS=$'\t' read -r file line line_kind ops; do
    op=$(tr ' ' '\n' <<< "$ops" | shuf -n 1 --random-source=<(yes "$seed:$file:$line"))
    old=$(sed -n "${line}p" "$file" | sed 's/^[ \t]*//')
    new=$(sed -n "${line}p" "$file" | mutate "$op")
    printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$next_id" "$file" "$line" "$old" "$new" "$test" "$line_kind" \
      | tee -a "$table"
    next_id=$((next_id + 1))
  done
