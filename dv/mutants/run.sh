#!/usr/bin/env bash
# usage: dv/mutants/run.sh [id...], all rows of dv/mutants/mutants.tsv by default
set -euo pipefail

cd "$(dirname "$0")/../.."
export table=dv/mutants/mutants.tsv
export out=build/mutants
jobs=${MUTANT_JOBS:-$(($(nproc) / 4 > 0 ? $(nproc) / 4 : 1))}

run_one() {
  local id=$1 file line old new test kind waiver
  IFS=$'\t' read -r _ file line old new test kind waiver < <(awk -F '\t' -v id="$id" '$1 == id' "$table")
  local dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv syn Makefile "$dir/"

  local result
  if [[ "$(sed -n "${line}p" "$dir/$file" | sed 's/^[ \t]*//')" != "$old" ]]; then
    result=gone
  else
    awk -v line="$line" -v text="$new" 'FNR == line { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) text } 1' \
      "$file" > "$dir/$file"
    make -C "$dir" test ONLY="$test" NPROC=2 > "$dir/make.log" 2>&1 || true

    # second line of each run's result: pass, fail, timeout or build
    local kinds
    kinds=$(find "$dir/build/test" -type f ! -name '*.log' -exec sed -s -n 2p {} + 2> /dev/null | sort -u | tr '\n' ' ')
    if [[ -z "$kinds" ]]; then
      result=norun
    elif [[ "$kinds" == *fail* ]]; then
      result=killed
    elif [[ "$kinds" == *build* ]]; then
      result=build
    elif [[ "$kinds" == *timeout* ]]; then
      result=timeout
    else
      result=survived
    fi
  fi

  printf '%s\t%s\n' "$id" "$result" > "$dir/result"
  printf '%-8s %s %s:%s (%s, %s)\n' "$result" "$id" "$file" "$line" "$test" "$kind"
}
export -f run_one

ids=("$@")
if ((${#ids[@]} == 0)); then
  mapfile -t ids < <(awk -F '\t' 'NR > 2 { print $1 }' "$table")
fi
if ((${#ids[@]} == 0)); then
  echo "error: $table has no rows" >&2
  exit 1
fi

# a kill counts only where the same tests pass on the unchanged tree
mkdir -p "$out"
rm -rf "$out/base"
mkdir -p "$out/base"
cp -r rtl dv syn Makefile "$out/base/"
tests=$(for id in "${ids[@]}"; do awk -F '\t' -v id="$id" '$1 == id { print $6 }' "$table"; done | sort -u | tr '\n' ' ')
if ! make -C "$out/base" test ONLY="$tests" > "$out/base/make.log" 2>&1; then
  echo "error: the tests ($tests) fail without mutants, see $out/base/make.log" >&2
  exit 1
fi

printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I '{}' bash -c 'run_one {}'

# a survivor passes only with a written waiver; a row that cannot run is an error
for id in "${ids[@]}"; do cat "$out/$id/result"; done | awk -F '\t' '
  FILENAME == table { if (FNR > 2) waiver[$1] = $8; next }
  {
    count[$2]++
    if ($2 == "survived" && waiver[$1] != "") waived++
    else if ($2 != "killed") bad++
  }
  END {
    printf "%d killed, %d survived (%d waived), %d gone, %d not built, %d timed out, %d without a run\n",
      count["killed"], count["survived"], waived, count["gone"], count["build"], count["timeout"], count["norun"]
    exit (bad > 0)
  }' table="$table" "$table" -
