#!/usr/bin/env bash
# usage: sim_tb.sh LOG FILELIST SEED [more words...]
# the top-level testbench with a random start state of the receiver
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
log=$1
filelist=$2
seed=$3
shift 3
exec "${SIM_RUN:-$here/sim_run.sh}" "$log" "$filelist" tb "$seed" \
    --two-state="random:$seed" --two-state-module mqr_rx "$@"
