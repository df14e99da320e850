#!/usr/bin/env bash
# =============================================================================
# coverage_run.sh : build and run the test lists with coverage
# =============================================================================
# Usage: coverage_run.sh OUT_DIR JOBS LIST...
# Every distinct file list, top and define set is built once. Each test then
# runs its own plusargs and writes OUT_DIR/tests/NAME/coverage.dat. With
# COVERAGE_REUSE=1 a build that already exists is kept.
set -u
out=$1
jobs=$2
shift 2
mkdir -p "$out/builds" "$out/tests"

# Modules that start from a random state cannot be picked one by one here, so
# those tests randomize every variable that has no initializer.
build_opts=(--binary --timing --assert --coverage-line --coverage-user -Wno-fatal
  --x-assign unique --x-initial unique -j 2 -MAKEFLAGS "-f $PWD/dv/verilator/large_files.mk")

# =============================================================================
# Collect tests
# =============================================================================
tests="$out/tests.txt"
: >"$tests"
for list in "$@"; do
  [ -f "$list" ] || continue
  while IFS='|' read -r name flist top seed random args; do
    name=$(echo "$name" | xargs)
    [ -z "$name" ] && continue
    case "$name" in \#*) continue ;; esac
    grep -q "^$name|" "$tests" && continue
    flist=$(echo "$flist" | xargs)
    top=$(echo "$top" | xargs)
    defines=""
    plusargs=""
    for word in $args; do
      case "$word" in
        +define+*) defines="$defines $word" ;;
        *) plusargs="$plusargs $word" ;;
      esac
    done
    key="$top-$(echo "$flist $defines" | md5sum | cut -c1-8)"
    printf '%s|%s|%s|%s|%s|%s|%s\n' "$name" "$flist" "$top" "$(echo "$seed" | xargs)" \
      "$(echo "$random" | xargs)" "$key" "$(echo "$defines|$plusargs" | xargs)" >>"$tests"
  done <"$list"
done

# =============================================================================
# Build
# =============================================================================
build_one() {
  local key=$1 flist=$2 top=$3 defines=$4
  local dir="$out/builds/$key"
  local start=$SECONDS
  if [ "${COVERAGE_REUSE:-0}" = 1 ] && [ -x "$dir/sim" ]; then
    echo "reused $key"
    return
  fi
  rm -rf "$dir"
  mkdir -p "$dir"
  # shellcheck disable=SC2086
  verilator "${build_opts[@]}" $defines -f "$flist" \
    --top-module "$top" -Mdir "$dir/obj" -o ../sim >"$dir/build.log" 2>&1
  local rc=$?
  echo "$((SECONDS - start))" >"$dir/build.time"
  if [ $rc -eq 0 ] && [ -x "$dir/sim" ]; then
    echo "built  $key ($((SECONDS - start)) s)"
  else
    echo "FAILED $key (build log $dir/build.log)"
    grep -m 3 '%Error' "$dir/build.log" | sed 's/^/    /'
  fi
}

build_slots=$(((jobs + 1) / 2))
while IFS='|' read -r flist top key defines; do
  while [ "$(jobs -rp | wc -l)" -ge "$build_slots" ]; do wait -n; done
  build_one "$key" "$flist" "$top" "$defines" &
done < <(cut -d'|' -f2,3,6,7 "$tests" | sort -u -t'|' -k3,3)
wait

# =============================================================================
# Run
# =============================================================================
run_one() {
  local name=$1 seed=$2 random=$3 key=$4 plusargs=$5
  local dir="$out/tests/$name"
  local sim="$out/builds/$key/sim"
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ ! -x "$sim" ]; then
    echo "NOTRUN $name (build $key failed)" | tee "$dir/result"
    return
  fi
  local reset=0
  [ "$random" != "-" ] && reset=2
  local start=$SECONDS
  # shellcheck disable=SC2086
  timeout "${TEST_TIMEOUT:-600}" "$sim" +verilator+seed+"$seed" +verilator+rand+reset+"$reset" \
    +verilator+coverage+file+"$dir/coverage.dat" $plusargs >"$dir/sim.log" 2>&1
  local rc=$?
  local took=$((SECONDS - start))
  if [ $rc -eq 0 ] && grep -q '^PASS' "$dir/sim.log" && ! grep -q '^FAIL' "$dir/sim.log"; then
    echo "PASS   $name (${took} s)" | tee "$dir/result"
  else
    echo "FAIL   $name (exit $rc, ${took} s, log $dir/sim.log)" | tee "$dir/result"
  fi
}

while IFS='|' read -r name _ _ seed random key rest; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$name" "$seed" "$random" "$key" "${rest#*|}" &
done <"$tests"
wait
cat "$out"/tests/*/result >"$out/results.txt" 2>/dev/null || :
