#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run the test list in parallel and count results
# =============================================================================
# Usage: run_tests.sh LIST BUILD_DIR JOBS
# Each list line: name | file list | top | seed | random-start modules | args.
# The simulator is reached through $SIM_WRAPPER, so this script names no tool.
set -u
here=$(dirname "$0")
list=$1
out=$2
jobs=${3:-4}
[ "$jobs" -ge 1 ] 2>/dev/null || { echo "run_tests.sh: JOBS takes a number of 1 or more" >&2; exit 2; }
mkdir -p "$out"
[ -f "$list" ] || { echo "run_tests.sh: no test list $list" >&2; exit 2; }

# A name listed twice, as in two joined lists, would share one log
twice=$(grep -v '^[[:space:]]*#' "$list" | cut -d'|' -f1 | tr -d ' \t' | grep -v '^$' | sort | uniq -d | xargs)
if [ -n "$twice" ]; then
  echo "run_tests.sh: listed twice in $list: $twice"
  echo "0 passed, 1 failed"
  exit 1
fi

run_one() {
  local name=$1 flist=$2 top=$3 seed=$4 random=$5 args=$6
  local log="$out/$name.log"
  # The wall-clock limit only stops a hung simulator, because each test's
  # cycle watchdog catches a hung design. The longest tests take many
  # minutes on a loaded two-core machine.
  # The processor seconds of each test, children included, go on its result
  # line and into NAME.time, which times.txt gathers for the run order.
  local TIMEFORMAT=%U+%S timing rc cpu
  # shellcheck disable=SC2086
  timing=$( { time { timeout "${TEST_TIMEOUT:-1800}" "$SIM_WRAPPER" "$flist" "$top" "$seed" "$random" \
                       $args >"$log" 2>&1; echo "rc $?"; }; } 2>&1 )
  rc=$(echo "$timing" | awk '$1 == "rc" { print $2 }')
  cpu=$(echo "$timing" | tail -n 1 | awk -F+ '{ printf "%.0f", $1 + $2 }')
  echo "$name $cpu" >"$out/$name.time"
  if [ "$rc" -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL" "$log"; then
    echo "PASS $name ${cpu} s" >"$out/$name.result"
  else
    local verdict="" note=""
    if [ -n "${KNOWN_ISSUES:-}" ]; then
      if verdict=$(python3 "$here/known_failures.py" --error-pattern "${SIM_ERROR_PATTERN:-}" \
                     "$KNOWN_ISSUES" "$name" "$log" "$rc"); then
        note=" known failure: $verdict"
      elif [ "$verdict" != "not listed" ]; then
        note=" listed, but $verdict"
      fi
    fi
    {
      echo "FAIL $name (exit $rc, ${cpu} s, log $log)$note"
      tail -n 5 "$log" | sed 's/^/    /'
    } >"$out/$name.result"
  fi
  cat "$out/$name.result"
}

# =============================================================================
# Run order
# =============================================================================
# Longest tests start first, so that the last test to finish is a short one.
# A test is weighed by its processor seconds in the previous run in OUT, else
# in the times file $TEST_TIMES. A test found in neither starts first, and
# equal weights keep the list order.
ordered="$out/order.list"
{
  cat "$out"/*.time 2>/dev/null
  echo "|"
  [ -f "${TEST_TIMES:-}" ] && grep -v '^#' "$TEST_TIMES"
  echo "|"
  cat "$list"
} | awk -F'|' '
  BEGIN { part = 0 }
  part == 0 && $0 == "|" { part = 1; next }
  part == 1 && $0 == "|" { part = 2; next }
  part < 2 {
    split($0, word, " ")
    if (word[1] != "" && !((word[1], part) in seconds)) seconds[word[1], part] = word[2] + 0
    next
  }
  {
    name = $1
    gsub(/[ \t]/, "", name)
    if (name == "" || name ~ /^#/) next
    if ((name, 0) in seconds) weight = seconds[name, 0]
    else if ((name, 1) in seconds) weight = seconds[name, 1]
    else weight = -1
    printf "%d\t%d\t%s\n", weight < 0 ? 1e9 : weight, NR, $0
  }' | sort -t "$(printf '\t')" -k1,1nr -k2,2n | cut -f 3- >"$ordered.new"
mv "$ordered.new" "$ordered"

# =============================================================================
# Runs
# =============================================================================
rm -f "$out"/*.result "$out"/*.time
while IFS='|' read -r name flist top seed random args; do
  name=$(echo "$name" | xargs)
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$name" "$(echo "$flist" | xargs)" "$(echo "$top" | xargs)" \
    "$(echo "$seed" | xargs)" "$(echo "$random" | xargs)" "$args" &
done <"$ordered"
wait
cat "$out"/*.result >"$out/results.txt" 2>/dev/null || : >"$out/results.txt"
cat "$out"/*.time 2>/dev/null | LC_ALL=C sort >"$out/times.txt"

# A listed test that fails by its listed misses alone does not fail the run,
# and is reported on a line of its own. known_failures.py judges each failed
# run against $KNOWN_ISSUES, with the simulator's error lines matched by
# $SIM_ERROR_PATTERN.
known=""
unexpected=0
while read -r _ name rest; do
  if [[ "$rest" == *") known failure: "* ]]; then
    known="$known $name"
  else
    unexpected=$((unexpected + 1))
  fi
done < <(grep '^FAIL' "$out/results.txt")
passed=$(grep -c '^PASS' "$out/results.txt")
[ -n "$known" ] && echo "known failures, listed in the known-issues list:$known"
echo "$passed passed, $unexpected failed"
[ "$passed" -gt 0 ] && [ "$unexpected" -eq 0 ]
