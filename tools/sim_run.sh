#!/usr/bin/env bash
# usage: sim_run.sh LOG FILELIST TOP SEED [more simulator words...]
set -euo pipefail
log=$1
filelist=$2
top=$3
seed=$4
shift 4
# one thread a run, because the runners keep every core busy with runs and
# more threads only cost processor time there
# SIM_STOP_AFTER_ERRORS ends a run at that many errors
exec poppy sim -F "$filelist" --top "$top" --seed "$seed" --threads "${SIM_THREADS:-1}" \
    ${SIM_STOP_AFTER_ERRORS:+--stop-after-errors "$SIM_STOP_AFTER_ERRORS"} "$@" >"$log" 2>&1
