#!/usr/bin/env bash
# top-level tests: one line per test, then "N passed, M failed"
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/tb}
sim=${SIM_TB:-$root/tools/sim_tb.sh}
jobs=${JOBS:-$(nproc)}
only=${TESTS:-}

# name build seed budget-in-cycles; the unit benches carry their own watchdog.
# a budget is about 25 % above the cycles of the passing run, rounded up, and
# of the longer run where the simulator and Verilator draw different plans
# the longest runs are listed first, so that the jobs started last are short
tests="
search_reset     small 51  23500000
search_drain     small 52  18100000
large_drain      large 32  2800000
large_drain_fft  large 53  3200000
large_drain_hold large 54  3200000
large_reset      large 33  2800000
search_level     small 66  25000000
search_lock      small 22  10800000
reset_traffic    small 19  2800000
drain_sweep      small 55  4700000
drain_sweep2     small 56  4700000
drain_sweep3     small 57  4700000
drain_fft        small 58  3200000
drain_llr_hold   small 59  3200000
reset_fft        small 60  2800000
reset_llr_hold   small 61  2800000
large_slip       large 34  2400000
large_drift_pos_flat      large 44  3200000
large_drift_neg_flat      large 45  3200000
large_drift_pos_multipath large 46  3200000
large_drift_neg_multipath large 47  3200000
large_mmse_flat_points  large 70  3200000
large_mmse_port_change  large 71  3200000
large_mmse_rank_one     large 72  3200000
large_mmse_cl4          large 73  2500000
large_mmse_cl2          large 74  2400000
large_mmse_ol           large 75  2400000
large_mmse_multipath    large 76  2400000
large_mmse_latency      large 77  1700000
large_power_schemes     large 88  2000000
large_power_layers      large 89  2400000
large_power_ramp        large 108 4000000
large_power_full        large 109 4700000
large_doppler_flat      large 94  2100000
large_doppler_multipath large 95  2100000
gating_1port            small 96  2400000
gating_4port            small 97  2400000
stall_reuse             small 98  2200000
stall_reuse_4port       small 99  2200000
stall_backlog           small 98  1230000
stall_overrun           small 104 2380000
gating_ext_4port        small 98  2400000
large_throughput_short  large 96  1300000
mmse_flat_points        small 78  3200000
power_schemes           small 85  2000000
power_layers            small 86  2400000
zero_channel            small 87  3600000
mmse_port_change        small 79  3200000
mmse_rank_one           small 80  2400000
mmse_cl2                small 81  2400000
mmse_cl4                small 82  2400000
mmse_ol                 small 83  1700000
mmse_multipath          small 84  1700000
drift_pos_flat      small 40  3200000
drift_neg_flat      small 41  3200000
drift_pos_multipath small 42  3200000
drift_neg_multipath small 43  3200000
drain            small 20  2800000
port_change      small 16  2000000
large_basic      large 31  1700000
large_mmse_ol3   large 93  900000
slip_later       small 90  1700000
slip_earlier     small 91  1700000
drain_quiet      small 92  2000000
unscheduled      small 14  3600000
crs_edge_high    small 18  1300000
crs_edge_low     small 17  1300000
ahead_stall      small 28  2800000
late_descriptor  small 15  2000000
overflow         small 21  2000000
flat_noiseless   small 13  1700000
flat_points      small 25  4700000
timing_slip      small 23  2400000
slip_multipath   small 23  2400000
power_offset     small 27  1700000
basic_sfbc       small 12  1700000
burst_boundary   small 12  1700000
flat_backoff     small 26  4700000
sparse_control   small 62  3200000
basic_single     small 11  1700000
headroom_sfbc4       small 63  1700000
large_headroom_sfbc4 large 64  1700000
headroom_multipath   small 65  1400000
cfo_half_spacing small 24  1700000
trk_acq_freq     small 100 1230000
trk_acq_freq_neg small 101 1230000
trk_acq_slip_pos small 102 1620000
trk_acq_slip_neg small 103 1620000
srch_drain_sweep small 105 490000
large_srch_drain_sweep large 106 490000
large_srch_switch large 107 120000
pss_unit         unit  1   0
pss_abort_unit   unit  1   0
sss_unit         unit  1   0
fft_unit         unit  1   0
fft_unit_small   unit  2   0
eq_solve_unit    unit  1   0
eq_gram_unit     unit  1   0
rb_gate_unit     unit  1   0
rb_ramp_unit     unit  1   0
eq_rate_unit     unit  1   0
eq_rate_unit_small unit 2  0
eq_unit          unit  1   0
eq_unit_small    unit  2   0
eq_gram_unit_small unit 2  0
interp_unit      unit  1   0
crs_unit         unit  2   0
crs_unit_large   unit  1   0
crs_taps_unit    unit  1   0
eq_solve_unit_small unit 2 0
model_selftest   c     1   0
tx_selftest      c     1   0
numpy_selftest   py    1   0
ctrl_large       unit  1   0
ctrl_small       unit  2   0
"

# run only when named in TESTS, because they take too long for every landing
outside_suite="
large_throughput        large 96  8000000
large_zero_channel      large 90  3600000
search_level_low        small 66  27000000
"

# expected to fail now: name, then the reason
known_issues="
drift_pos_multipath the window slips sum to -3 for a drift of -4.17 samples counted from the loop's reference, one subframe after the acquisition subframe, which is 1.17 samples and beyond the one sample allowed; the model's loops make the same slips, and the large build's form of the test makes 4
"

tx_sources="$root/dv/tx/mqr_tx.c $root/dv/tx/mqr_tx_phy.c $root/dv/tx/mqr_tx_dpi.c"
model_sources=$(ls "$root"/dv/model/mqr_model_*.c | grep -v selftest)
sim_run=${SIM_RUN:-$root/tools/sim_run.sh}

# unit benches: file list, top and extra simulator words
unit_words() {
    case $1 in
    ctrl_large) echo "$root/dv/ctrl/ctrl.f tb_ctrl" ;;
    ctrl_small) echo "$root/dv/ctrl/ctrl.f tb_ctrl -G NC=1 -G NA=2 -G ML=2 --two-state=random:2 --two-state-module mqr_ctrl" ;;
    fft_unit) echo "$root/dv/fft/tb_fft.f tb_fft $root/dv/fft/fft_ref.c $root/dv/model/mqr_model_fft.c -I$root/dv/model +define+MQR_FFT_BITEXACT" ;;
    fft_unit_small) echo "$root/dv/fft/tb_fft.f tb_fft $root/dv/fft/fft_ref.c $root/dv/model/mqr_model_fft.c -I$root/dv/model +define+MQR_FFT_BITEXACT -G NUM_CARRIERS=1 -G NUM_ANTENNAS=2 --two-state=random:2 --two-state-module mqr_fft" ;;
    pss_unit) echo "$root/dv/pss/tb_pss.f tb_pss $root/dv/pss/tb_pss.c $root/dv/model/mqr_model_pss.c +seed=1" ;;
    pss_abort_unit) echo "$root/dv/pss/tb_pss.f tb_pss $root/dv/pss/tb_pss.c $root/dv/model/mqr_model_pss.c +seed=1 +abort_eighth" ;;
    sss_unit) echo "$root/dv/sss/tb_sss.f tb_sss $tx_sources $(echo $model_sources) +seed=1" ;;
    rb_gate_unit) echo "$root/dv/rb/tb_rb_gate.f tb_rb_gate" ;;
    rb_ramp_unit) echo "$root/dv/rb/tb_rb_ramp.f tb_rb_ramp $(echo $model_sources) -I$root/dv/model" ;;
    eq_gram_unit) echo "$root/dv/eq_gram/tb_eq_gram.f tb_eq_gram $root/dv/eq_gram/gram_ref.c" ;;
    eq_gram_unit_small) echo "$root/dv/eq_gram/tb_eq_gram.f tb_eq_gram $root/dv/eq_gram/gram_ref.c -G NA=2 -G ML=2 --two-state=random:2 --two-state-module mqr_eq_gram" ;;
    interp_unit) echo "$root/dv/interp/tb_interp.f tb_interp $root/dv/interp/tb_interp.c $root/dv/model/mqr_model_interp.c $root/dv/model/mqr_model_rb.c -I$root/dv/model" ;;
    crs_unit) echo "$root/dv/crs/tb_crs.f tb_crs $(echo $model_sources) -I$root/dv/model -G NC=1 -G NA=2 --two-state=random:2 --two-state-module mqr_crs_est" ;;
    crs_unit_large) echo "$root/dv/crs/tb_crs.f tb_crs $(echo $model_sources) -I$root/dv/model" ;;
    crs_taps_unit) echo "$root/dv/crs_taps/tb_crs_taps.f tb_crs_taps $(echo $model_sources) -I$root/dv/model" ;;
    eq_rate_unit) echo "$root/dv/eq_rate/tb_eq_rate.f tb_eq_rate" ;;
    eq_rate_unit_small) echo "$root/dv/eq_rate/tb_eq_rate.f tb_eq_rate -G NA=2 -G ML=2 --two-state=random:2 --two-state-module mqr_equalizer" ;;
    eq_unit) echo "$root/dv/eq/tb_eq.f tb_eq $(echo $model_sources) -I$root/dv/model +seed=1" ;;
    eq_unit_small) echo "$root/dv/eq/tb_eq.f tb_eq $(echo $model_sources) -I$root/dv/model +seed=2 -G NA=2 -G ML=2 --two-state=random:2 --two-state-module mqr_equalizer" ;;
    eq_solve_unit) echo "$root/dv/eq/tb_eq_solve.f tb_eq_solve $root/dv/eq/tb_eq_solve.c $(echo $model_sources) -I$root/dv/model" ;;
    eq_solve_unit_small) echo "$root/dv/eq/tb_eq_solve.f tb_eq_solve $root/dv/eq/tb_eq_solve.c $(echo $model_sources) -I$root/dv/model -G MAX_LAYERS=2 --two-state=random:2 --two-state-module mqr_eq_solve" ;;
    esac
}
mkdir -p "$build"

known_reason() {
    echo "$known_issues" | awk -v name="$1" '$1 == name { $1 = ""; sub(/^ /, ""); print; exit }'
}

run_body() {
    local name=$1 kind=$2 seed=$3 budget=$4
    local log="$build/$name.log"
    local status=0
    case $kind in
    c)
        local sources
        if [ "$name" = tx_selftest ]; then
            sources="$root/dv/tx/mqr_tx_selftest.c $root/dv/tx/mqr_tx.c $root/dv/tx/mqr_tx_phy.c"
        else
            sources="$root/dv/model/mqr_model_selftest.c $model_sources"
        fi
        if gcc -std=c99 -O2 -Wall -I"$root/dv/model" -o "$build/$name" $sources -lm >"$log" 2>&1; then
            "$build/$name" >>"$log" 2>&1 || status=1
        else
            status=1
        fi
        ;;
    py)
        python3 "$root/dv/numpy/selftest.py" >"$log" 2>&1 || status=1
        grep -q "^PASSED" "$log" || status=1
        ;;
    unit)
        local words
        words=$(unit_words "$name")
        # shellcheck disable=SC2086
        "$sim_run" "$log" $(echo "$words" | cut -d' ' -f1-2) "$seed" $(echo "$words" | cut -d' ' -f3-) || status=1
        grep -Eq "^[0-9]+ passed, 0 failed" "$log" || status=1
        ;;
    small | large)
        "$sim" "$log" "$root/dv/tb/tb_$kind.f" "$seed" $tx_sources $model_sources \
            "+test=$name" "+seed=$seed" "+budget=$budget" || status=1
        # a pass needs the testbench's own verdict as well as a clean exit
        grep -q "^TEST $name PASSED" "$log" || status=1
        ;;
    esac
    echo "$status" >"$build/$name.status"
}

[ -n "$only" ] && tests="$tests$outside_suite"

# wall and processor seconds of each run, the pool's wait included in the wall time
run_one() {
    local start=$SECONDS TIMEFORMAT='%U %S'
    { time run_body "$@" 2>&3; } 3>&2 2>"$build/$1.cpu"
    echo "$((SECONDS - start))" >"$build/$1.time"
}

selected=$(echo "$tests" | awk -v only="$only" 'NF == 4 && (only == "" || index(" " only " ", " " $1 " "))')
while read -r name kind seed budget; do
    [ -n "$name" ] && rm -f "$build/$name.status" "$build/$name.log" "$build/$name.time" "$build/$name.cpu"
done <<<"$selected"

running=0
while read -r name kind seed budget; do
    [ -z "$name" ] && continue
    run_one "$name" "$kind" "$seed" "$budget" &
    running=$((running + 1))
    if [ "$running" -ge "$jobs" ]; then
        wait -n
        running=$((running - 1))
    fi
done <<<"$selected"
wait

passed=0
failed=0
while read -r name kind seed budget; do
    [ -z "$name" ] && continue
    status=$(cat "$build/$name.status" 2>/dev/null || echo 1)
    reason=$(known_reason "$name")
    took=$(cat "$build/$name.time" 2>/dev/null || echo "?")
    cpu=$(awk 'NF == 2 { printf "%.0f", $1 + $2 }' "$build/$name.cpu" 2>/dev/null)
    took="$took s, ${cpu:-?} s of processor time"
    if [ "$status" = 0 ]; then
        echo "PASS  $name (seed $seed, $took)"
        passed=$((passed + 1))
    elif [ -n "$reason" ]; then
        echo "KNOWN $name (seed $seed, $took): $reason"
    else
        echo "FAIL  $name (seed $seed, $took), log $build/$name.log"
        failed=$((failed + 1))
    fi
done <<<"$selected"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
