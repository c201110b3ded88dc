#!/usr/bin/env bash
# accuracy runs of every mode at both input levels on the large build, then the
# comparison of their equalized points with the NumPy model
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
. "$root/dv/numpy/run_jobs.sh"
build=${BUILD_DIR:-$root/build}/accuracy
sim=${SIM_TB:-$root/tools/sim_tb.sh}
jobs=${JOBS:-2}
seed=${SEED:-5}
subframes=${SUBFRAMES:-8}
rule=${RULE:-interpolate}

# mode, level and transmitter backoff in dB; the backoffs put the mean symbol
# power 0.5 dB below the top and 0.5 dB above the bottom of the FFT's window.
# Every port sends its PDSCH at its own CRS EPRE in every scheme, so a mode
# of spatial multiplexing has the mean symbol power of transmit diversity on
# the same ports and takes its backoffs
runs="
sfbc2 top    11.93
sfbc2 bottom 10.93
sfbc4 top    14.49
sfbc4 bottom 13.49
mmse2 top    11.93
mmse2 bottom 10.93
mmse4 top    14.49
mmse4 bottom 13.49
"

if ! python3 -c "import numpy" 2>/dev/null; then
    echo "NumPy is not installed, accuracy not measured"
    exit 1
fi
python3 "$root/dv/numpy/selftest.py" || exit 1

tx_sources="$root/dv/tx/mqr_tx.c $root/dv/tx/mqr_tx_phy.c $root/dv/tx/mqr_tx_dpi.c"
model_sources=$(ls "$root"/dv/model/mqr_model_*.c | grep -v selftest)
budget=$(((subframes + 3) * 307200))

run_one() {
    local mode=$1 level=$2 backoff=$3
    local dir="$build/${mode}_$level"
    rm -rf "$dir"
    mkdir -p "$dir"
    # shellcheck disable=SC2086
    "$sim" "$dir/sim.log" "$root/dv/tb/tb_large.f" "$seed" $tx_sources $model_sources "+test=large_accuracy" \
        "+seed=$seed" "+budget=$budget" "+acc_mode=$mode" "+acc_dir=$dir" "+acc_backoff=$backoff" \
        "+acc_subframes=$subframes" || true
    if grep -q "^TEST large_accuracy PASSED" "$dir/sim.log"; then
        echo "run $mode $level: passed"
    else
        echo "run $mode $level: FAILED, log $dir/sim.log"
        touch "$dir/failed"
    fi
}

run_jobs "$jobs" run_one <<<"$runs"
dirs=$(echo "$runs" | awk -v build="$build" 'NF == 3 { printf " %s/%s_%s", build, $1, $2 }')

status=0
for dir in $dirs; do
    [ -e "$dir/failed" ] && status=1
done
# shellcheck disable=SC2086
python3 "$root/dv/numpy/accuracy.py" --rule "$rule" --json "$build/accuracy.json" $dirs | tee "$build/accuracy.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || status=1
exit $status
