#!/usr/bin/env bash
# run.sh proof NAME SBY TASK | run.sh bug ID
# writes build/test/formal.NAME or build/test/formal.bug.ID: PASS or FAIL, the kind, the seconds
set -eu -o pipefail

BUILD=${BUILD:-build}
FORMAL_TIMEOUT=${FORMAL_TIMEOUT:-900}
root=$(pwd)
mkdir -p "$BUILD/test" "$BUILD/formal"

# sby_run,dir,source root,sby file,task: prints the sby verdict (PASS, FAIL, ERROR, UNKNOWN or timeout)
sby_run() {
  local dir=$1 src=$2 sby=$3 task=$4 rc=0 timer=()
  rm -rf "$dir/run"
  # the processor time goes to cpu.txt, because a loaded machine stretches the wall time
  if [[ -x /usr/bin/time ]]; then timer=(/usr/bin/time -f 'cpu %U %S' -o "$dir/cpu.txt"); fi
  (cd "$src/dv/formal" && TMPDIR=/tmp "${timer[@]}" timeout "$FORMAL_TIMEOUT" sby -f "$sby.sby" $task \
    -d "$dir/run") > "$dir/sby.log" 2>&1 || rc=$?
  if [[ $rc == 124 ]]; then
    echo timeout
  else
    sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$dir/sby.log" | tail -n 1 | grep . || echo ERROR
  fi
}

record() {
  local target=$1 result=$2 kind=$3 name=$4 note=$5
  printf '%-6s %s%s\n' "$result" "$name" "$note" | tee "$BUILD/test/$target"
  printf '%s\n%s\n' "$kind" "$SECONDS" >> "$BUILD/test/$target"
}

SECONDS=0
case $1 in
  proof)
    name=$2 sby=$3 task=${4:-}
    dir=$root/$BUILD/formal/$name
    mkdir -p "$dir"
    verdict=$(sby_run "$dir" "$root" "$sby" "$task")
    case $verdict in
      PASS) record "formal.$name" PASS pass "formal $name" "" ;;
      FAIL) record "formal.$name" FAIL fail "formal $name" " (property fails, see $BUILD/formal/$name/sby.log)" ;;
      timeout) record "formal.$name" FAIL timeout "formal $name" " (time-out, see $BUILD/formal/$name/sby.log)" ;;
      *) record "formal.$name" FAIL fail "formal $name" " ($verdict, see $BUILD/formal/$name/sby.log)" ;;
    esac
    ;;
  bug)
    id=$2
    dir=$root/$BUILD/formal/bug.$id
    rm -rf "$dir" && mkdir -p "$dir/src/dv"
    IFS=$'\t' read -r _ file line old new proof < <(awk -F '\t' -v id="$id" '$1 == id' dv/formal/bugs.tsv)
    spec=$(tr ' ' '\n' <<< "$FORMAL_PROOFS" | awk -F : -v proof="$proof" '$1 == proof')
    cp -r rtl "$dir/src/"
    cp -r dv/sva dv/formal "$dir/src/dv/"
    # the bug goes into the copy only, on the named line
    if [[ -z "$spec" ]] || ! awk -v line="$line" -v old="$old" -v new="$new" '
        NR == line { at = index($0, old); if (!at) exit 1; $0 = substr($0, 1, at - 1) new substr($0, at + length(old)); done = 1 }
        { print } END { exit !done }' "$file" > "$dir/src/$file"; then
      record "formal.bug.$id" FAIL fail "formal bug $id" " (row does not apply to $file line $line)"
      exit 0
    fi
    verdict=$(sby_run "$dir" "$dir/src" "$(cut -d : -f 2 <<< "$spec")" "$(cut -d : -f 3 <<< "$spec")")
    # a counterexample from reset, or a failed induction step, is a failed proof
    assertion=$(sed -n 's/.*failed assertion \([^ ]*\) .*/\1/p' "$dir/sby.log" | head -n 1)
    if [[ $verdict == UNKNOWN ]] && grep -q 'Temporal induction failed' "$dir/sby.log" && [[ -n $assertion ]]; then
      verdict=FAIL
    fi
    case $verdict in
      FAIL) record "formal.bug.$id" PASS pass "formal bug $id" " (caught by $proof, $assertion)" ;;
      timeout) record "formal.bug.$id" FAIL timeout "formal bug $id" " (time-out, see $BUILD/formal/bug.$id/sby.log)" ;;
      *) record "formal.bug.$id" FAIL fail "formal bug $id" " ($proof returned $verdict, see $BUILD/formal/bug.$id/sby.log)" ;;
    esac
    ;;
  *)
    echo "usage: $0 proof NAME SBY [TASK] | bug ID" >&2
    exit 2
    ;;
esac
