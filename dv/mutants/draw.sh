#!/usr/bin/env bash
# usage: dv/mutants/draw.sh -t test -n count [-s seed] rtl/file.sv[:first-last]...
set -euo pipefail

cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
count=""
seed=bodmin-ht
test=""

usage() {
  echo "usage: $0 -t test -n count [-s seed] rtl/file.sv[:first-last]..." >&2
  exit 2
}

while getopts "n:t:s:" option; do
  case $option in
    n) count=$OPTARG ;;
    t) test=$OPTARG ;;
    s) seed=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[[ -n "$test" && "$count" =~ ^[1-9][0-9]*$ && $# -gt 0 ]] || usage

# files and line ranges, each drawn once
ranges=()
for spec in "$@"; do
  file=${spec%%:*}
  range=${spec#"$file"}
  range=${range#:}
  first=1
  last=1000000000
  if [[ -n "$range" ]]; then
    [[ "$range" =~ ^([0-9]+)-([0-9]+)$ ]] || usage
    first=${BASH_REMATCH[1]}
    last=${BASH_REMATCH[2]}
  fi
  if [[ ! -f "$file" ]]; then
    echo "error: $file does not exist, no rows drawn" >&2
    exit 1
  fi
  drawn=$(awk -F '\t' -v file="$file" -v first="$first" -v last="$last" \
    'NR > 2 && $2 == file && $3 >= first && $3 <= last { print $1 }' "$table" | tr '\n' ' ')
  if [[ -n "$drawn" ]]; then
    echo "error: $spec already holds rows ($drawn), rows are drawn once per file or range" >&2
    exit 1
  fi
  ranges+=("$file" "$first" "$last")
done
if [[ ! -d dv/unit/$test ]]; then
  echo "note: dv/unit/$test does not exist yet, the rows will be listed as not run until it does" >&2
fi

# candidate lines: file, line, kind, operators that apply, in a fixed order
candidates() {
  local file=$1 first=$2 last=$3
  awk -v first="$first" -v last="$last" '
    BEGIN {
      declaration = "^(logic|wire|reg|bit|int|integer|input|output|inout|parameter|localparam|" \
        "typedef|module|endmodule|import|genvar|package|endpackage|function|endfunction|" \
        "task|endtask|struct|enum|[a-z_]+_[te])([^a-z_0-9]|$)"
      control = "valid|start|enable|_en[^a-z]|we_|re_|req|state|count|flush|rst|ptr|sel|full|" \
        "empty|last|done|lock|parity|index|slot|cycle|window|timer|ready|ack"
    }
    # macro mapping, never simulated
    /^`ifdef BHT_SRAM_MACROS/ { macros = 1 }
    /^`(else|endif)/ { macros = 0 }
    macros || FNR < first || FNR > last { next }
    {
      code = $0
      sub(/\/\/.*/, "", code)
      sub(/^[ \t]+/, "", code)
      sub(/[ \t]+$/, "", code)
      if (code == "" || code ~ /^[`}\)]/ || code ~ declaration || $0 ~ /\t/) next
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
    }' "$file"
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

pool=$(mktemp)
trap 'rm -f "$pool"' EXIT
for ((i = 0; i < ${#ranges[@]}; i += 3)); do
  candidates "${ranges[i]}" "${ranges[i + 1]}" "${ranges[i + 2]}"
done > "$pool"

# half the rows in control logic, the odd one too
control_count=$(((count + 1) / 2))
data_count=$((count / 2))
control_pool=$(awk -F '\t' '$3 == "control"' "$pool" | wc -l)
data_pool=$(awk -F '\t' '$3 == "data"' "$pool" | wc -l)
if ((control_pool < control_count || data_pool < data_count)); then
  echo "error: $control_pool control and $data_pool data lines available, $control_count and $data_count asked for" >&2
  exit 1
fi

next_id=$(awk -F '\t' 'NR > 2 { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")

for kind in control data; do
  if [[ $kind == control ]]; then n=$control_count; else n=$data_count; fi
  ((n > 0)) || continue
  awk -F '\t' -v kind="$kind" '$3 == kind' "$pool" \
    | shuf -n "$n" --random-source=<(yes "$seed:$kind")
done | while IFS=$'\t' read -r file line line_kind ops; do
  op=$(tr ' ' '\n' <<< "$ops" | shuf -n 1 --random-source=<(yes "$seed:$file:$line"))
  old=$(sed -n "${line}p" "$file" | sed 's/^[ \t]*//')
  new=$(sed -n "${line}p" "$file" | mutate "$op")
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$next_id" "$file" "$line" "$old" "$new" "$test" "$line_kind" \
    | tee -a "$table"
  next_id=$((next_id + 1))
done
