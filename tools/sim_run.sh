#!/usr/bin/env bash
# usage: sim_run.sh LOG FILELIST TOP SEED [more simulator words...]
set -euo pipefail
log=$1
filelist=$2
top=$3
seed=$4
shift 4
exec poppy sim -F "$filelist" --top "$top" --seed "$seed" "$@" >"$log" 2>&1
