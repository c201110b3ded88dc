#!/usr/bin/env bash
# sign errors stage by stage: the multipath spatial-multiplexing test of the
# large build and the one-port stall test with every modulation, with and
# without its sink stalls, each put through the NumPy model by stage_swap.py
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
. "$root/dv/numpy/run_jobs.sh"
build=${BUILD_DIR:-$root/build}/stage_swap
sim=${SIM_TB:-$root/tools/sim_tb.sh}
jobs=${JOBS:-3}
multipath_seeds=${MULTIPATH_SEEDS:-76}
reuse_seed=${REUSE_SEED:-98}

if ! python3 -c "import numpy" 2>/dev/null; then
    echo "NumPy is not installed, nothing measured"
    exit 1
fi

tx_sources="$root/dv/tx/mqr_tx.c $root/dv/tx/mqr_tx_phy.c $root/dv/tx/mqr_tx_dpi.c"
model_sources=$(ls "$root"/dv/model/mqr_model_*.c | grep -v selftest)

# folder, test, build, seed, budget, then plusargs
runs="mmse_multipath_SEED large_mmse_multipath large SEED 2400000"
runs=$(for seed in $multipath_seeds; do echo "${runs//SEED/$seed}"; done
    echo "reuse_stall_$reuse_seed stall_reuse small $reuse_seed 2200000 +reuse_mod_cycle"
    echo "reuse_no_stall_$reuse_seed stall_reuse small $reuse_seed 2200000 +reuse_mod_cycle +reuse_no_stall")

run_one() {
    local name=$1 test=$2 kind=$3 seed=$4 budget=$5
    shift 5
    local dir="$build/$name"
    rm -rf "$dir"
    mkdir -p "$dir"
    # shellcheck disable=SC2086
    "$sim" "$dir/sim.log" "$root/dv/tb/tb_$kind.f" "$seed" $tx_sources $model_sources "+test=$test" \
        "+seed=$seed" "+budget=$budget" "+dump_dir=$dir" "$@" || true
    # the rates are measured here, so a run counts when it ended with its verdict
    # and failed on nothing but a sign-error limit
    if grep -Eq "^TEST $test (PASSED|FAILED)" "$dir/sim.log" &&
        ! grep "ERROR" "$dir/sim.log" | grep -vq "sign error rate"; then
        echo "run $name: ended, no error but the sign-error limits"
    else
        echo "run $name: no verdict or another error, log $dir/sim.log"
        touch "$dir/failed"
    fi
}

run_jobs "$jobs" run_one <<<"$runs"

status=0
{
    failed=0
    while read -r name _; do
        [ -z "$name" ] && continue
        if [ -e "$build/$name/failed" ]; then
            failed=1
            continue
        fi
        python3 "$root/dv/numpy/stage_swap.py" "$build/$name" || failed=1
        echo
    done <<<"$runs"
    # the multipath seeds together
    if [ "$(echo "$multipath_seeds" | wc -w)" -gt 1 ]; then
        folders=$(for seed in $multipath_seeds; do echo "$build/mmse_multipath_$seed"; done)
        # shellcheck disable=SC2086
        python3 "$root/dv/numpy/stage_swap.py" $folders || failed=1
    fi
    exit $failed
} | tee "$build/stage_swap.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || status=1

stall=$build/reuse_stall_$reuse_seed
still=$build/reuse_no_stall_$reuse_seed
same=1
for file in td crs est ch eq llr; do
    cmp -s "$stall/$file.txt" "$still/$file.txt" || same=0
done
if [ "$same" = 1 ]; then
    echo "stall_reuse seed $reuse_seed: every stream and LLR equal with and without the stalls" | tee -a "$build/stage_swap.txt"
else
    echo "stall_reuse seed $reuse_seed: the streams differ with and without the stalls" | tee -a "$build/stage_swap.txt"
fi
exit $status
