#!/usr/bin/env bash
# usage: dv/tb/bugs/run.sh [id...]
# writes build/test/test.bug.ID: PASS when the bug's test fails as it must, the kind, the seconds
set -euo pipefail

cd "$(dirname "$0")/../../.."
root=$PWD
table=dv/tb/bugs/bugs.tsv
build=${BUILD:-build}
[[ $build == /* ]] || build=$root/$build
jobs=${TOP_BUILD_JOBS:-2}
mkdir -p "$build/test"

# the copies share the compiler cache of the main build, so only the changed modules compile
export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}

ids=("$@")
if ((${#ids[@]} == 0)); then
  mapfile -t ids < <(awk -F '\t' 'NR > 2 && $1 ~ /^T[0-9]+$/ { print $1 }' "$table" | sort -u)
fi

record() {
  local id=$1 result=$2 kind=$3 note=$4
  printf '%-6s %s%s\n' "$result" "test bug $id" "$note" | tee "$build/test/test.bug.$id"
  printf '%s\n%s\n' "$kind" "$SECONDS" >> "$build/test/test.bug.$id"
}

# a row names a line of a copied file, or with line "-" a file that joins the copy's file list;
# the line is a hint, and a row whose old text has moved still applies while the text is unique
apply_rows() {
  local id=$1 copy=$2 file line old new at count
  while IFS=$'\t' read -r _ file line old new _; do
    if [[ $line == - ]]; then
      [[ -f $file ]] || { echo "$file not found"; return 1; }
      echo "$file" >> "$copy/dv/tb/files.f"
      continue
    fi
    at=$line
    if ! sed -n "${line}p" "$file" | grep -qF -- "$old"; then
      count=$(grep -cF -- "$old" "$file" || true)
      [[ $count == 1 ]] || { echo "$file line $line: old text not found, or found $count times"; return 1; }
      at=$(grep -nF -- "$old" "$file" | cut -d : -f 1)
      echo "note: $id $file: line $line is now $at" >&2
    fi
    old="$old" new="$new" awk -v line="$at" '
      FNR == line { at = index($0, ENVIRON["old"]); $0 = substr($0, 1, at - 1) ENVIRON["new"] substr($0, at + length(ENVIRON["old"])) }
      { print }' "$file" > "$copy/$file"
  done < <(awk -F '\t' -v id="$id" 'NR > 2 && $1 == id' "$table")
}

for id in "${ids[@]}"; do
  SECONDS=0
  test=$(awk -F '\t' -v id="$id" 'NR > 2 && $1 == id { print $6; exit }' "$table")
  message=$(awk -F '\t' -v id="$id" 'NR > 2 && $1 == id { print $7; exit }' "$table")
  [[ -n $test ]] || { record "$id" FAIL fail " (no row in $table)"; continue; }

  # a test named dv/unit/NAME is that unit testbench with seed 1, any other name a
  # top-level test of build 1-1
  if [[ $test == dv/unit/* ]]; then
    [[ -f $test/files.f ]] || { record "$id" FAIL fail " ($test has no files.f)"; continue; }
    target=unit.${test#dv/unit/}.1
  else
    line=$(awk -v test="$test" '$1 == test { print NR; exit }' dv/tb/tests.list)
    [[ -n $line ]] || { record "$id" FAIL fail " ($test is not in dv/tb/tests.list)"; continue; }
    target=top.1-1.$line
  fi

  copy=$build/bugs/$id
  rm -rf "$copy" && mkdir -p "$copy/build/test"
  cp -r Makefile rtl dv syn "$copy/"
  if ! problem=$(apply_rows "$id" "$copy"); then
    record "$id" FAIL fail " (row does not apply: $problem)"
    continue
  fi

  # the copy runs the one test, which must fail with the row's message, so a build error,
  # a time-out or another error is no catch
  rc=0
  make -C "$copy" BUILD=build BUILDS=1-1 NPROC="$jobs" TOP_BUILD_JOBS="$jobs" UNIT_BUILD_JOBS="$jobs" \
    "$target" > "$copy/make.log" 2>&1 || rc=$?
  result=$(head -n 1 "$copy/build/test/$target" 2> /dev/null | awk '{ print $1 }')
  kind=$(sed -n 2p "$copy/build/test/$target" 2> /dev/null)
  log=$copy/build/test/$target.log
  if [[ $result == FAIL && $kind == fail && -n $message ]] && grep -qF -- "$message" "$log"; then
    record "$id" PASS pass " (caught by $test, $(grep -m 1 -F -- "$message" "$log"))"
  else
    record "$id" FAIL "${kind:-build}" " ($test gave ${result:-no result}, ${kind:-no run}, see $copy)"
  fi
done
