#!/usr/bin/env bash
# usage: verilator.sh LOG FILELIST SEED [C sources and plusargs...]
# the top-level testbench under Verilator, called with the words that the test
# runner gives the simulator; the model of a file list is built once and kept
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
log=$1
filelist=$2
seed=$3
shift 3

sources=()
plusargs=()
for word in "$@"; do
    case $word in
    +*) plusargs+=("$word") ;;
    *) sources+=("$word") ;;
    esac
done

model=${VERILATOR_DIR:-$(dirname "$log")/verilator}/$(basename "$filelist" .f)
mkdir -p "$model"

# tests of one build share its model, so the first one builds it and the rest
# wait; an unchanged model is neither verilated nor compiled again
if ! (
    flock 9
    verilator --binary --timing --top-module tb -Mdir "$model" \
        -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
        --build-jobs "${VERILATOR_JOBS:-2}" --MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" \
        -CFLAGS "-I$root/dv/model -I$root/dv/tx" \
        -F "$filelist" "${sources[@]}" >"$model/build.log" 2>&1
) 9>"$model.lock"; then
    echo "verilator build of $filelist failed, see $model/build.log" >"$log"
    exit 1
fi

# random start state from the seed, and a run that goes on past an error as
# the simulator's does
status=0
"$model/Vtb" "${plusargs[@]}" +verilator+rand+reset+2 "+verilator+seed+$seed" \
    +verilator+error+limit+1000000 >"$log" 2>&1 || status=$?

# errors leave the exit status at 0 once the limit is raised
if grep -q "%Error" "$log"; then
    status=1
fi
exit "$status"
