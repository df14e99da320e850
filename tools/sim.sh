#!/usr/bin/env bash
# =============================================================================
# sim.sh : run one test in the simulator
# =============================================================================
# Usage: sim.sh FILE_LIST TOP SEED RANDOM_MODULES [ARGS...]
# RANDOM_MODULES is a comma-separated list of modules that start from a random
# state seeded by SEED, or "-" for none. ARGS are +define+ and +plusarg words.
# With SIM_MODE=elab the design is only compiled and elaborated.
# SIM_THREADS caps the threads of the run and of its build (1 unless set).
# SIM_CACHE names a folder where builds are kept between runs (none if empty).
set -u
flist=$1
top=$2
seed=$3
random=$4
shift 4

random_opts=()
if [ "$random" != "-" ]; then
  random_opts+=("--two-state=random:$seed")
  IFS=',' read -ra modules <<<"$random"
  for module in "${modules[@]}"; do
    random_opts+=(--two-state-module "$module")
  done
fi

# Threads and build cache
# Tests run side by side, about one job per core, and poppy's extra threads
# then cost processor time without shortening the run. The cache is safe to
# share between parallel runs, because poppy writes each entry under a new
# name and links it in place, and checks an entry against the sources before
# using it.
threads=${SIM_THREADS:-1}
run_opts=(--threads "$threads" --build-threads "$threads")
if [ -n "${SIM_CACHE:-}" ]; then
  mkdir -p "$SIM_CACHE"
  run_opts+=(--cache "$SIM_CACHE")
fi

if [ "${SIM_MODE:-sim}" = elab ]; then
  exec "${SIM_BIN:-poppy}" elab -f "$flist" --top "$top" "$@"
fi

exec "${SIM_BIN:-poppy}" sim -f "$flist" --top "$top" --seed "$seed" "${run_opts[@]}" \
  "${random_opts[@]}" "$@"
