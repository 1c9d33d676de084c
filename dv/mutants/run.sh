#!/usr/bin/env bash
# usage: dv/mutants/run.sh locate [-u] | one id | summary [id...]
set -euo pipefail

cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
build=${BUILD:-build}
out=$build/mutants
seeds=${SEEDS:-1 2 3}
sim_args=${SIM_ARGS:-+verilator+rand+reset+2}
max_waivers=2
proof_limit=1800
# the compiler cache of the unit testbench builds, as the Makefile sets it
cache=$build/ccache
[[ $cache == /* ]] || cache=$root/$cache
export CCACHE_DIR=${CCACHE_DIR:-$cache} CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root} CCACHE_DEPEND=${CCACHE_DEPEND:-1}

# rows of the table, or the one row given
rows() {
  awk -F '\t' -v id="${1:-}" 'NR > 2 && $1 ~ /^M[0-9]+$/ && (id == "" || $1 == id)' "$table"
}

# the line column is only a hint, and while the table is unchanged since its
# last commit the hint is first carried through the RTL edits made since then,
# because the same text can stand on several nearby lines (reset and flush
# branches)
table_commit() {
  local commit
  git rev-parse --is-inside-work-tree > /dev/null 2>&1 || return 0
  commit=$(git log -1 --format=%H -- "$table" 2> /dev/null) || return 0
  [[ -n "$commit" ]] && git diff --quiet "$commit" -- "$table" 2> /dev/null && echo "$commit"
  return 0
}

map_hint() {
  local commit=$1 file=$2 hint=$3
  if [[ -z "$commit" ]] || ! git cat-file -e "$commit:$file" 2> /dev/null; then
    echo "$hint"
    return
  fi
  git diff -U0 "$commit" -- "$file" | awk -v hint="$hint" '
    /^@@ / && !done {
      split(substr($2, 2), old, ",")
      split(substr($3, 2), new, ",")
      a = old[1] + 0; b = (2 in old) ? old[2] + 0 : 1
      c = new[1] + 0; d = (2 in new) ? new[2] + 0 : 1
      if (b > 0 && hint >= a && hint < a + b) {
        mapped = c + (hint - a < d ? hint - a : (d > 0 ? d - 1 : 0))
        done = 1
      } else if ((b > 0 && a + b <= hint) || (b == 0 && a < hint)) {
        shift += d - b
      } else {
        done = 1
      }
    }
    END { print (mapped != "" ? mapped : hint + shift) }'
}

# id, file, hint, line or 0, found|gone|ambiguous
locate_rows() {
  local commit id file hint old mapped
  commit=$(table_commit)
  rows "${1:-}" | while IFS=$'\t' read -r id file hint old _; do
    if [[ ! -f "$file" ]]; then
      printf '%s\t%s\t%s\t0\tgone\n' "$id" "$file" "$hint"
      continue
    fi
    mapped=$(map_hint "$commit" "$file" "$hint")
    old="$old" awk -v id="$id" -v file="$file" -v hint="$hint" -v mapped="$mapped" '
      {
        text = $0
        sub(/^[ \t]+/, "", text)
        if (text != ENVIRON["old"]) next
        distance = FNR > mapped ? FNR - mapped : mapped - FNR
        if (!found || distance < best) { best = distance; at = FNR; found = 1; tie = 0 }
        else if (distance == best) tie = 1
      }
      END {
        status = !found ? "gone" : (tie ? "ambiguous" : "found")
        printf "%s\t%s\t%s\t%d\t%s\n", id, file, hint, (status == "found" ? at : 0), status
      }' "$file"
  done
}

locate() {
  local update=0 located
  [[ "${1:-}" == "-u" ]] && update=1
  located=$(locate_rows)
  awk -F '\t' '$5 != "found" || $3 != $4 {
    if ($5 == "found") printf "%s %s: line %s is now %s\n", $1, $2, $3, $4
    else printf "%s %s: text near line %s is %s\n", $1, $2, $3, $5
  }' <<< "$located"
  if ((update)); then
    awk -F '\t' -v OFS='\t' 'FILENAME == "-" { if ($5 == "found") line[$1] = $4; next }
      FNR > 2 && ($1 in line) { $3 = line[$1] } 1' - "$table" <<< "$located" > "$table.new"
    mv "$table.new" "$table"
  fi
}

# first line of a unit result: PASS, FAIL, SKIP, KNOWN or BUILD
unit_state() {
  local test=$1 seed state
  [[ -f dv/unit/$test/files.f ]] || { echo "no testbench dv/unit/$test"; return; }
  for seed in $seeds; do
    state=$(head -n 1 "$build/test/unit.$test.$seed" 2> /dev/null | awk '{ print $1 }')
    [[ -n "$state" ]] || { echo "unit tests of $test not run"; return; }
    [[ "$state" == PASS ]] || { echo "unit tests of $test do not pass"; return; }
  done
  echo pass
}

# copy of the RTL with the row applied
mutate_copy() {
  local from=$1 to=$2 file=$3 line=$4 new=$5
  mkdir -p "$to"
  cp -r $from "$to/"
  new="$new" awk -v line="$line" 'FNR == line { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["new"] } 1' \
    "$file" > "$to/$file"
}

one() {
  local id=$1 row file hint old new test kind waiver dir state located line status seed rc base limit proof
  row=$(rows "$id")
  [[ -n "$row" ]] || { echo "error: $id is not in $table" >&2; exit 1; }
  IFS=$'\t' read -r _ file hint old new test kind waiver <<< "$row"
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"

  finish() {
    # the copied sources and the objects of the changed build are dropped once
    # the outcome is known, so that a whole run stays small on disk; the logs stay
    rm -rf "$dir/rtl" "$dir/dv" "$dir/syn" "$dir/gold" "$dir/gate"
    [[ -d "$dir/build" ]] && find "$dir/build" -type f ! -name '*.log' -delete
    printf '%s\t%s\t%s\t%s\n' "$id" "$1" "$2" "$test" > "$dir/result"
    printf '%-8s %-18s %s:%s (%s, %s)%s\n' "$id" "$(outcome "$1")" "$file" "$hint" "$test" "$kind" "${2:+, $2}"
    exit 0
  }

  state=$(unit_state "$test")
  [[ "$state" == pass ]] || finish notrun "$state"
  located=$(locate_rows "$id")
  IFS=$'\t' read -r _ _ _ line status <<< "$located"
  [[ "$status" != gone ]] || finish gone "the old text is no longer in $file"
  [[ "$status" != ambiguous ]] || finish ambiguous "the old text stands on two lines equally near line $hint"
  hint=$line
  grep -qx "$file" dv/unit/$test/files.f || finish untested "$file is not in dv/unit/$test/files.f"

  # equivalence proof in place of a test: a yosys script or eqy on the input cone of
  # the changed flops, or sby on a miter of the whole unit reset in its first cycle
  for proof in dv/mutants/eqy/$id.{ys,eqy,sby}; do
    [[ -f $proof ]] || continue
    mkdir -p "$dir/gold"
    cp -r rtl "$dir/gold/"
    mutate_copy rtl "$dir/gate" "$file" "$line" "$new"
    rc=0
    case $proof in
      *.ys)
        (cd "$dir" && TMPDIR=/tmp timeout "$proof_limit" yosys -q -l proof.log "$root/$proof" > /dev/null 2>&1) || rc=$?
        ;;
      *.eqy)
        (cd "$dir" && MAKEFLAGS= TMPDIR=/tmp timeout "$proof_limit" eqy -f -d eqy "$root/$proof" > proof.log 2>&1) || rc=$?
        ;;
      *.sby)
        # both copies go into one design, so the changed one is renamed
        cp -r dv/mutants/eqy "$dir/"
        sed -i 's/\<bht_/gate_bht_/g' "$dir"/gate/rtl/*.sv
        (cd "$dir" && MAKEFLAGS= TMPDIR=/tmp timeout "$proof_limit" sby -f -d sby "$root/$proof" > proof.log 2>&1) || rc=$?
        ;;
    esac
    ((rc == 0)) || finish unproved "$proof fails, see $dir/proof.log"
    finish proved "$proof"
  done

  # the changed copy is built with the flags of the unit testbench, counters
  # included, so that the compiler cache holds every object but those of the
  # changed module
  mutate_copy "rtl dv syn Makefile" "$dir" "$file" "$line" "$new"
  MAKEFLAGS= make -C "$dir" BUILD=build UNIT_BUILD_JOBS=1 "build/unit/$test/sim" > "$dir/build.log" 2>&1 || true
  [[ -x "$dir/build/unit/$test/sim" ]] || finish build "the changed copy does not build, see $dir/build/unit/$test/build.log"

  # stop at the first failing seed; the wall-clock limit is a multiple of the unchanged run
  for seed in $seeds; do
    base=$(sed -n 3p "$build/test/unit.$test.$seed" 2> /dev/null)
    limit=$((${base:-60} * 10 + 60))
    rc=0
    (cd "$dir" && timeout "$limit" build/unit/$test/sim +verilator+seed+$seed $sim_args) > "$dir/seed$seed.log" 2>&1 || rc=$?
    # a wall-clock stop is no kill, only the testbench's own cycle watchdog is one
    if ((rc == 124)); then
      finish timeout "seed $seed still ran after ${limit}s of wall-clock time"
    elif ((rc != 0)) || ! grep -qx 'TEST PASSED' "$dir/seed$seed.log"; then
      finish killed "seed $seed fails"
    fi
  done
  [[ -n "$waiver" ]] && finish waived "$waiver"
  finish survived "every seed passes"
}

# words of the summary; a row that does not build or whose line is gone leaves the
# table, and a row whose unit tests do not pass yet is not part of the run
outcome() {
  case $1 in
    proved) echo "proved equivalent" ;;
    notrun) echo "not run" ;;
    build) echo "not built" ;;
    unproved) echo "not proved" ;;
    timeout) echo "timed out" ;;
    ambiguous) echo "not placed" ;;
    untested) echo "not tested" ;;
    missing) echo "no result" ;;
    *) echo "$1" ;;
  esac
}

summary() {
  local ids=("$@") id waivers
  if ((${#ids[@]} == 0)); then
    mapfile -t ids < <(rows | cut -f 1)
  fi
  waivers=$(rows | awk -F '\t' '$8 != ""' | wc -l)
  for id in "${ids[@]}"; do
    if [[ -f "$out/$id/result" ]]; then
      cat "$out/$id/result"
    else
      printf '%s\tmissing\tno result in %s\t%s\n' "$id" "$out/$id" "$(rows "$id" | cut -f 6)"
    fi
  done | while IFS=$'\t' read -r id state reason test; do
    printf '%s\t%s\t%s\t%s\n' "$id" "$test" "$(outcome "$state")" "$reason"
  done | awk -F '\t' -v waivers="$waivers" -v max_waivers="$max_waivers" '
    BEGIN { print "mutant   unit         outcome            reason" }
    {
      printf "%-8s %-12s %-18s %s\n", $1, $2, $3, $4
      count[$3]++
      if ($3 !~ /^(killed|proved equivalent|waived|gone|not built|not run)$/) failing++
    }
    END {
      if (waivers > max_waivers) {
        printf "error: %d waivers in the table, at most %d allowed\n", waivers, max_waivers
        failing++
      }
      printf "mutants: %d killed, %d proved equivalent, %d waived, %d survived, %d gone, %d not built, %d not run",
        count["killed"], count["proved equivalent"], count["waived"], count["survived"], count["gone"],
        count["not built"], count["not run"]
      other = NR - count["killed"] - count["proved equivalent"] - count["waived"] - count["survived"] \
        - count["gone"] - count["not built"] - count["not run"]
      if (other) printf ", %d without a valid result", other
      printf "\n"
      exit (failing > 0)
    }'
}

case "${1:-}" in
  locate) shift; locate "$@" ;;
  one) [[ $# == 2 ]] || { echo "usage: $0 one id" >&2; exit 2; }; one "$2" ;;
  summary) shift; summary "$@" ;;
  *) echo "usage: $0 locate [-u] | one id | summary [id...]" >&2; exit 2 ;;
esac
