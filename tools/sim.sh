#!/usr/bin/env bash
# =============================================================================
# sim.sh : run one test in the simulator
# =============================================================================
# Usage: sim.sh FILE_LIST TOP SEED RANDOM_MODULES [ARGS...]
# RANDOM_MODULES is a comma-separated list of modules that start from a random
# state seeded by SEED, or "-" for none. ARGS are +define+ and +plusarg words.
# With SIM_MODE=elab the design is only compiled and elaborated.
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

if [ "${SIM_MODE:-sim}" = elab ]; then
  exec "${SIM_BIN:-poppy}" elab -f "$flist" --top "$top" "$@"
fi

exec "${SIM_BIN:-poppy}" sim -f "$flist" --top "$top" --seed "$seed" "${random_opts[@]}" "$@"
