#!/usr/bin/env bash
# usage: dv/coverage/report.sh dir run...
set -euo pipefail

cd "$(dirname "$0")/../.."
dir=$1
shift
line_goal=90
branch_goal=90
lines_waive=dv/coverage/lines.waive
points_waive=dv/coverage/points.waive

# one data file per run, or the report is void
missing=()
files=()
# a run that fails writes no data; a failing run of a listed known issue is
# left out of the figures and named
for run in "$@"; do
  file=$dir/$run.dat
  if [[ -s $file ]] && head -n 1 "$file" | grep -q '^# SystemC::Coverage'; then
    files+=("$file")
  elif [[ "$(head -n 1 "$dir/../test/$run" 2> /dev/null | awk '{ print $1 }')" == KNOWN ]]; then
    echo "coverage: no data from $run, a listed known issue that failed"
  else
    missing+=("$run")
  fi
done
if ((${#missing[@]})); then
  echo "error: no coverage data from ${#missing[@]} runs: ${missing[*]}"
  exit 1
fi
verilator_coverage --write "$dir/merged.dat" "${files[@]}" > "$dir/merge.log" 2>&1 \
  || { cat "$dir/merge.log"; echo "error: verilator_coverage could not merge the runs"; exit 1; }

# one record per point and instance: type, file, line, column, span, comment, name, count
tr '\001\002' '\036\037' < "$dir/merged.dat" | awk -F "'" -v OFS='\t' '
  /^#/ { next }
  NF != 3 || $1 != "C " { print "unparsed", NR; next }
  {
    n = split($2, field, "\036")
    delete key
    for (i = 2; i <= n; i++) {
      split(field[i], pair, "\037")
      key[pair[1]] = pair[2]
    }
    name = key["h"]
    sub(/^__vlAnonCG_/, "", name)
    print key["t"], key["f"], key["l"], key["n"], (key["S"] != "" ? key["S"] : key["l"]), key["o"], name, $3 + 0
  }' > "$dir/points.tsv"
if grep -q '^unparsed' "$dir/points.tsv"; then
  echo "error: lines of $dir/merged.dat not understood: $(awk '$1 == "unparsed" { printf " %s", $2 }' "$dir/points.tsv")"
  exit 1
fi

# exit code 2 is a missed target, which fails unless dv/known_issues.list
# has a line for coverage; any other failure fails
target_missed() {
  if [[ $1 == 2 ]] && awk '$1 == "coverage" { found = 1 } END { exit !found }' dv/known_issues.list; then
    echo "coverage target missed (listed in dv/known_issues.list)"
  else
    status=1
  fi
}

# line and branch coverage of rtl/: a source line counts when a line or branch
# point spans it and is covered when one of them, in any instance or build, was
# reached; a branch is one direction of an if or a ?: at one place in the source
status=0
awk -F '\t' -v waive="$lines_waive" -v line_goal=$line_goal -v branch_goal=$branch_goal \
  -v out="$dir/uncovered.txt" '
  BEGIN {
    while ((getline entry < waive) > 0) {
      if (entry ~ /^#/ || entry ~ /^[ \t]*$/) continue
      if (split(entry, part, "\t") < 3 || part[1] !~ /^rtl\/[^:]+:[0-9]+$/ || part[3] == "") {
        printf "error: %s: line not understood: %s\n", waive, entry
        bad = 1
        continue
      }
      waived[part[1]] = part[2]
    }
  }
  $1 == "line" || $1 == "branch" {
    if ($2 !~ /^rtl\//) next
    pieces = split($5, piece, ",")
    for (i = 1; i <= pieces; i++) {
      first = last = piece[i]
      if (piece[i] ~ /-/) { split(piece[i], span, "-"); first = span[1]; last = span[2] }
      for (line = first + 0; line <= last + 0; line++) {
        where = $2 ":" line
        lines[where] += $8
      }
    }
    if ($1 == "branch") {
      where = $2 ":" $3
      branch[where "\t" $4 "\t" $6] += $8
    }
  }
  END {
    for (where in waived) {
      if (!(where in lines)) {
        printf "error: %s names %s, which holds no coverage point\n", waive, where
        bad = 1
        continue
      }
      split(where, place, ":")
      text = ""
      for (i = 1; (getline source < place[1]) > 0; i++) if (i == place[2]) text = source
      close(place[1])
      gsub(/^[ \t]+|[ \t]+$/, "", text)
      if (text != waived[where]) {
        printf "error: %s names %s, which now reads \"%s\"\n", waive, where, text
        bad = 1
      }
    }
    for (where in lines) {
      if (where in waived) { line_waived++; continue }
      line_total++
      if (lines[where] > 0) line_hit++
      else print "line", where > out
    }
    for (id in branch) {
      split(id, part, "\t")
      if (part[1] in waived) { branch_waived++; continue }
      branch_total++
      if (branch[id] > 0) branch_hit++
      else print "branch", part[1], "col " part[2], part[3] > out
    }
    line_pct = line_total ? 100 * line_hit / line_total : 0
    branch_pct = branch_total ? 100 * branch_hit / branch_total : 0
    printf "coverage of rtl/: lines %d of %d (%.1f%%), branches %d of %d (%.1f%%), %d lines and %d branches excluded in %s\n",
      line_hit, line_total, line_pct, branch_hit, branch_total, branch_pct, line_waived, branch_waived, waive
    if (!line_total || !branch_total) { print "error: no line or branch point in rtl/"; bad = 1 }
    if (line_pct < line_goal) { printf "coverage target missed: lines under %d%%\n", line_goal; missed = 1 }
    if (branch_pct < branch_goal) { printf "coverage target missed: branches under %d%%\n", branch_goal; missed = 1 }
    exit bad ? 1 : (missed ? 2 : 0)
  }' "$dir/points.tsv" || target_missed $?
[[ -f $dir/uncovered.txt ]] && sort -V -o "$dir/uncovered.txt" "$dir/uncovered.txt"

# cover points of the testbench, each hit or waived
if [[ -f dv/tb/env/bht_coverage.svh ]]; then
  awk -F '\t' -v waive="$points_waive" -v out="$dir/points_missed.txt" '
    BEGIN {
      while ((getline entry < waive) > 0) {
        if (entry ~ /^#/ || entry ~ /^[ \t]*$/) continue
        if (split(entry, part, " ") < 2) {
          printf "error: %s: line not understood: %s\n", waive, entry
          bad = 1
          continue
        }
        waived[part[1]] = 1
      }
    }
    $1 == "covergroup" { count[$7] += $8 }
    END {
      for (name in waived) if (!(name in count)) {
        printf "error: %s names %s, which is no cover point\n", waive, name
        bad = 1
      }
      for (name in count) {
        total++
        if (count[name] > 0) hit++
        else if (name in waived) excused++
        else { print name > out; missed++ }
      }
      printf "cover points: %d of %d hit, %d waived in %s, %d missed\n", hit, total, excused, waive, missed
      if (!total) { print "error: no cover point in the coverage data"; bad = 1 }
      if (missed) printf "coverage target missed: cover points, listed in %s\n", out
      exit bad ? 1 : (missed ? 2 : 0)
    }' "$dir/points.tsv" || target_missed $?
else
  echo "error: dv/tb/env/bht_coverage.svh is missing, so the cover points cannot be checked"
  status=1
fi

exit $status
