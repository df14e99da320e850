#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run the test list in parallel and count results
# =============================================================================
# Usage: run_tests.sh LIST BUILD_DIR JOBS
# Each list line: name | file list | top | seed | random-start modules | args.
# The simulator is reached through $SIM_WRAPPER, so this script names no tool.
set -u
list=$1
out=$2
jobs=${3:-4}
mkdir -p "$out"

run_one() {
  local name=$1 flist=$2 top=$3 seed=$4 random=$5 args=$6
  local log="$out/$name.log"
  # The wall-clock limit only stops a hung simulator, because each test's
  # cycle watchdog catches a hung design. The longest tests take many
  # minutes on a loaded two-core machine.
  # The processor seconds of each test, children included, go on its result
  # line, so that the cost of the list can be read from results.txt.
  local TIMEFORMAT=%U+%S timing rc cpu
  # shellcheck disable=SC2086
  timing=$( { time { timeout "${TEST_TIMEOUT:-1800}" "$SIM_WRAPPER" "$flist" "$top" "$seed" "$random" \
                       $args >"$log" 2>&1; echo "rc $?"; }; } 2>&1 )
  rc=$(echo "$timing" | awk '$1 == "rc" { print $2 }')
  cpu=$(echo "$timing" | tail -n 1 | awk -F+ '{ printf "%.0f", $1 + $2 }')
  if [ "$rc" -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL" "$log"; then
    echo "PASS $name ${cpu} s" >"$out/$name.result"
  else
    {
      echo "FAIL $name (exit $rc, ${cpu} s, log $log)"
      tail -n 5 "$log" | sed 's/^/    /'
    } >"$out/$name.result"
  fi
  cat "$out/$name.result"
}

rm -f "$out"/*.result
while IFS='|' read -r name flist top seed random args; do
  name=$(echo "$name" | xargs)
  [ -z "$name" ] && continue
  case "$name" in \#*) continue ;; esac
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$name" "$(echo "$flist" | xargs)" "$(echo "$top" | xargs)" \
    "$(echo "$seed" | xargs)" "$(echo "$random" | xargs)" "$args" &
done <"$list"
wait
cat "$out"/*.result >"$out/results.txt" 2>/dev/null || : >"$out/results.txt"

# A failing test named as ``test NAME`` in the known-issues list does not
# fail the run, and is reported on its own line.
known=""
unexpected=0
while read -r _ name _; do
  if [ -f "${KNOWN_ISSUES:-}" ] && grep -q "test \`\`$name\`\`" "$KNOWN_ISSUES"; then
    known="$known $name"
  else
    unexpected=$((unexpected + 1))
  fi
done < <(grep '^FAIL' "$out/results.txt")
passed=$(grep -c '^PASS' "$out/results.txt")
[ -n "$known" ] && echo "known failures, listed in the known-issues list:$known"
echo "$passed passed, $unexpected failed"
[ "$passed" -gt 0 ] && [ "$unexpected" -eq 0 ]
