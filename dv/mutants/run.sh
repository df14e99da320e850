#!/usr/bin/env bash
# =============================================================================
# run.sh : run drawn mutants on copies of the tree
# =============================================================================
# Usage: run.sh [--table FILE] [--units FILE] [--out DIR] [--jobs N] [--update]
#               all | ID...
# Each mutant is applied to its own copy under OUT/ID and its row's test runs
# there through dv/scripts/run_tests.sh, so the sources are never changed.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
table=dv/mutants/mutants.tsv
units=""
out=build/mutants
jobs=$(nproc)
update=0
ids=()
while [ $# -gt 0 ]; do
  case "$1" in
    --table) table=$2; shift 2 ;;
    --units) units=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --update) update=1; shift ;;
    -*) echo "run.sh: unknown option $1" >&2; exit 2 ;;
    *) ids+=("$1"); shift ;;
  esac
done
cd "$root" || exit 2
[ "$jobs" -ge 1 ] 2>/dev/null || { echo "run.sh: --jobs takes a number of 1 or more" >&2; exit 2; }
[ ${#ids[@]} -gt 0 ] || { echo "run.sh: name mutant ids or all" >&2; exit 2; }
[ -f "$table" ] || { echo "run.sh: no table $table" >&2; exit 2; }
if [ -n "$units" ] && [ ! -f "$units" ]; then
  echo "run.sh: no unit list $units" >&2
  exit 2
fi
mkdir -p "$out"
out=$(cd "$out" && pwd)

export SIM_WRAPPER=${SIM_WRAPPER:-tools/sim.sh}
# A wall-clock limit of this many times the clean run, and at least the floor
timeout_factor=${MUTANT_TIMEOUT_FACTOR:-10}
timeout_floor=${MUTANT_TIMEOUT_MIN:-60}

# =============================================================================
# Row selection
# =============================================================================
# Rows are id file line old new class unit operator test status note, and
# lines starting with # are comments.
rows_file="$out/selected.tsv"
enabled=""
[ -n "$units" ] && enabled=$(sed 's/#.*//' "$units" | xargs)
awk -F'\t' -v want="${ids[*]}" -v listed="$units" -v enabled="$enabled" '
  BEGIN {
    n = split(want, list, " ")
    for (i = 1; i <= n; i++) wanted[list[i]] = 1
    m = split(enabled, names, " ")
    for (i = 1; i <= m; i++) unit_on[names[i]] = 1
  }
  /^#/ || $1 == "id" || NF == 0 { next }
  ("all" in wanted) && (listed == "" || ($7 in unit_on)) { print; next }
  ($1 in wanted) { print }
' "$table" >"$rows_file"

selected=$(wc -l <"$rows_file")
if [ "$selected" -eq 0 ]; then
  echo "run.sh: no rows selected from $table"
  echo "mutants: 0 passed, 1 failed"
  exit 1
fi
for id in "${ids[@]}"; do
  [ "$id" = all ] && continue
  cut -f1 "$rows_file" | grep -qx "$id" || { echo "run.sh: no row $id" >&2; exit 2; }
done

# =============================================================================
# Tree copies and the build check
# =============================================================================
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -a rtl dv tools "$1"/
}

test_line() {
  awk -F'|' -v name="$1" '{ n = $1; gsub(/ /, "", n) } n == name { print; exit }' dv/tests.list
}

# The test's own file list is elaborated with its defines. A mutant that fails
# here never reaches the simulator, so it cannot count as a kill.
build_check() {
  local dir=$1 line=$2
  local flist top args defines=()
  flist=$(echo "$line" | cut -d'|' -f2 | xargs)
  top=$(echo "$line" | cut -d'|' -f3 | xargs)
  args=$(echo "$line" | cut -d'|' -f6-)
  for word in $args; do
    case "$word" in
      +define+*)
        IFS='+' read -ra parts <<<"${word#+define+}"
        for part in "${parts[@]}"; do [ -n "$part" ] && defines+=("-D$part"); done
        ;;
    esac
  done
  (cd "$dir" && slang -q -Wnone --timescale 1ns/1ps --top "$top" "${defines[@]}" -f "$flist") || return 1
  # shellcheck disable=SC2086
  (cd "$dir" && SIM_MODE=elab "$SIM_WRAPPER" "$flist" "$top" - - $args >"$dir/elab.log" 2>&1)
}

# Runs one test in DIR with its logs in LOG and prints PASS, FAIL, TIMEOUT or
# ERROR
run_test() {
  local dir=$1 line=$2 name=$3 limit=$4 log=$5
  rm -rf "$log"
  mkdir -p "$log"
  echo "$line" >"$log/list"
  (cd "$dir" && TEST_TIMEOUT=$limit dv/scripts/run_tests.sh "$log/list" "$log" 1 >"$log/runner.txt" 2>&1)
  local result
  result=$(cat "$log/$name.result" 2>/dev/null | head -n 1)
  case "$result" in
    "PASS $name" | "PASS $name "*) echo PASS ;;
    "FAIL $name (exit 124,"*) echo TIMEOUT ;;
    "FAIL $name"*) echo FAIL ;;
    *) echo ERROR ;;
  esac
}

# =============================================================================
# Clean runs
# =============================================================================
# Every test that the selected rows use must pass on an unchanged copy first,
# and its time sets the wall-clock limit of its mutants. The clean runs share
# the copy, each with a log folder of its own.
clean="$out/clean"
copy_tree "$clean"
clean_run() {
  local name=$1 line=$2 start verdict
  start=$(date +%s)
  verdict=$(run_test "$clean" "$line" "$name" 600 "$clean/log_$name")
  echo "$verdict $(($(date +%s) - start + 1))" >"$clean/verdict_$name"
}

names=$(cut -f9 "$rows_file" | sort -u)
for name in $names; do
  line=$(test_line "$name")
  if [ -z "$line" ]; then
    echo "run.sh: test $name is not in dv/tests.list"
    echo "mutants: 0 passed, 1 failed"
    exit 1
  fi
  if ! build_check "$clean" "$line" >"$clean/build_$name.log" 2>&1; then
    echo "run.sh: the unchanged tree does not build for $name, see $clean/build_$name.log"
    echo "mutants: 0 passed, 1 failed"
    exit 1
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  clean_run "$name" "$line" &
done
wait

declare -A limit clean_seconds
for name in $names; do
  verdict=ERROR
  seconds=0
  [ -f "$clean/verdict_$name" ] && read -r verdict seconds <"$clean/verdict_$name"
  if [ "$verdict" != PASS ]; then
    echo "run.sh: $name fails on the unchanged tree, see $clean/log_$name/$name.log"
    echo "mutants: 0 passed, 1 failed"
    exit 1
  fi
  cp "$clean/log_$name/$name.log" "$clean/test_$name.log"
  clean_seconds[$name]=$seconds
  limit[$name]=$((seconds * timeout_factor > timeout_floor ? seconds * timeout_factor : timeout_floor))
done

# =============================================================================
# Mutants
# =============================================================================
# Outcome is killed, survived, timeout, build-error or line-gone. The line is
# found by its old text, nearest to the recorded number, because edits above
# it move it.
run_mutant() {
  local id=$1 file=$2 number=$3 old=$4 new=$5 name=$6
  local dir="$out/$id"
  local result="$dir/result"
  copy_tree "$dir"

  local found
  found=$(OLD="$old" awk -v want="$number" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] {
      d = NR - want; if (d < 0) d = -d
      if (best == "" || d < nearest) { best = NR; nearest = d }
    }
    END { print (best == "" ? 0 : best) }' "$dir/$file")
  if [ "$found" -eq 0 ]; then
    printf '%s\tline-gone\t%s:%s\n' "$id" "$file" "$number" >"$result"
    return
  fi

  OLD="$old" NEW="$new" awk -v at="$found" '
    NR == at {
      i = index($0, ENVIRON["OLD"])
      $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"]))
    }
    { print }' "$dir/$file" >"$dir/$file.mutant" && mv "$dir/$file.mutant" "$dir/$file"
  local changed
  changed=$(diff "$file" "$dir/$file" | grep -c '^[<>]')
  if [ "$changed" -ne 2 ]; then
    printf '%s\terror\t%s:%s changed %s lines\n' "$id" "$file" "$found" "$changed" >"$result"
    return
  fi
  diff "$file" "$dir/$file" >"$dir/mutant.diff"

  local line
  line=$(test_line "$name")
  if ! build_check "$dir" "$line" >"$dir/build.log" 2>&1; then
    printf '%s\tbuild-error\t%s:%s\n' "$id" "$file" "$found" >"$result"
    return
  fi

  case $(run_test "$dir" "$line" "$name" "${limit[$name]}" "$dir/mutant_log") in
    FAIL) printf '%s\tkilled\t%s:%s\n' "$id" "$file" "$found" >"$result" ;;
    PASS) printf '%s\tsurvived\t%s:%s\n' "$id" "$file" "$found" >"$result" ;;
    TIMEOUT) printf '%s\ttimeout\t%s:%s\n' "$id" "$file" "$found" >"$result" ;;
    *) printf '%s\terror\t%s:%s runner gave no result\n' "$id" "$file" "$found" >"$result" ;;
  esac
}

# A mutant's copy of the tree goes once its verdict is written, and its logs,
# diff and result stay. The copy of a mutant that does not build is kept
# beside its log.
prune_copy() {
  local dir=$1
  [ -f "$dir/result" ] || return 0
  [ "$(cut -f2 "$dir/result")" = build-error ] && return 0
  rm -rf "${dir:?}/rtl" "$dir/dv" "$dir/tools"
}

# Mutants of the longest tests start first, in table order among equals
while IFS= read -r row; do
  printf '%s\t%s\n' "${clean_seconds[$(cut -f9 <<<"$row")]}" "$row"
done <"$rows_file" | sort -t "$(printf '\t')" -s -k1,1nr | cut -f 2- >"$out/order.tsv"

while IFS=$'\t' read -r id file number old new _ _ _ name _ _; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  { run_mutant "$id" "$file" "$number" "$old" "$new" "$name"; prune_copy "$out/$id"; } &
done <"$out/order.tsv"
wait

# =============================================================================
# Summary
# =============================================================================
# A kill passes, and so does a survivor whose row is equivalent or waived with
# a note. A survivor named as ``mutant ID`` in the known-issues list is
# reported on its own line and does not fail the run. Everything else fails,
# and more than two waivers fail the run.
known_issues=${KNOWN_ISSUES:-doc/known_issues.rst}
results="$out/results.tsv"
: >"$results"
while IFS=$'\t' read -r id _; do
  cat "$out/$id/result" 2>/dev/null || printf '%s\terror\tno result\n' "$id"
done <"$rows_file" >"$results"

paste "$rows_file" "$results" | awk -F'\t' -v table="$table" -v known_issues="$known_issues" '
  BEGIN {
    while ((getline text < table) > 0) {
      split(text, f, "\t")
      if (f[10] == "waived") waived++
    }
    while ((getline text < known_issues) > 0)
      while (match(text, /mutant ``M[0-9]+``/)) {
        listed[substr(text, RSTART + 9, RLENGTH - 11)] = 1
        text = substr(text, RSTART + RLENGTH)
      }
  }
  {
    id = $1; status = $10; note = $11; outcome = $13; where = $14
    count[outcome]++
    accepted = outcome == "killed" ||
      (outcome == "survived" && (status == "equivalent" || status == "waived") &&
       note != "" && note != "-")
    known = !accepted && outcome == "survived" && (id in listed)
    if (known) known_list = known_list " " id
    if (accepted) passed++; else if (!known) failed++
    mark = accepted ? "ok  " : known ? "KNOWN" : "FAIL"
    printf "%s %-11s %s %s (%s)%s\n", mark, outcome, id, where, $9,
      outcome == "survived" && accepted ? ", " status : ""
  }
  END {
    printf "killed %d, survived %d, timeout %d, build-error %d, line-gone %d, error %d\n",
      count["killed"], count["survived"], count["timeout"], count["build-error"],
      count["line-gone"], count["error"]
    if (count["build-error"] + count["line-gone"] > 0)
      print "rows that do not build or whose line is gone leave the table with run.sh --update"
    if (waived > 2) {
      printf "%d rows are waived, and at most two may be\n", waived
      failed++
    }
    if (known_list != "")
      printf "known survivors, listed in the known-issues list:%s\n", known_list
    printf "mutants: %d passed, %d failed\n", passed, failed
    exit (failed > 0 || passed == 0)
  }'
verdict=$?

# =============================================================================
# Table update
# =============================================================================
# Status takes the outcome, except that equivalent and waived rows keep theirs
# while they survive, and the line number follows a line that has moved. Rows
# that do not build or whose line is gone leave.
if [ "$update" -eq 1 ]; then
  awk -F'\t' -v OFS='\t' -v results="$results" '
    BEGIN {
      while ((getline text < results) > 0) {
        split(text, f, "\t")
        outcome[f[1]] = f[2]
        where[f[1]] = f[3]
      }
    }
    /^#/ || $1 == "id" || NF == 0 || !($1 in outcome) || outcome[$1] == "error" { print; next }
    {
      o = outcome[$1]
      if (where[$1] ~ /:[0-9]+$/) $3 = substr(where[$1], match(where[$1], /:[0-9]+$/) + 1)
      if (o == "build-error" || o == "line-gone") {
        printf "removed %s: %s\n", $1, o > "/dev/stderr"
        next
      }
      if (o != "survived" || ($10 != "equivalent" && $10 != "waived")) $10 = o
      print
    }' "$table" >"$table.new" && mv "$table.new" "$table"
fi
exit $verdict
