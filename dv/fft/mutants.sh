#!/usr/bin/env bash
# Deliberate test bugs for the FFT testbench. Each one is applied to a copy of
# rtl/ and dv/ under OUT, never to the product, and the testbench must fail on
# it. A build error would not count as a kill, so every bug below compiles.
# usage: dv/fft/mutants.sh OUT
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:?usage: mutants.sh OUT}
sim=${SIM_RUN:-$root/tools/sim_run.sh}
mkdir -p "$out"

# name@file@text in the product@text in the copy
mutants="
no_size_rule@mqr_fft_sched.v@(output_wait_reg < {1'b0, cand_size_reg})@1'b1
twiddle_quadrant@mqr_fft_tw.v@twiddle_re_next = -sin_value;@twiddle_re_next = sin_value;
lowest_lane_first@mqr_fft_sched.v@entry_eligible[other] && older_reg[other][entry]@entry_eligible[other] && (other < entry)
token_overtaken@mqr_fft_sched.v@rb_slot_free[LANE] && !behind_token@rb_slot_free[LANE]
butterfly_rounds_up@mqr_fft_bf.v@up = (SHIFT > 0) && low[HALF_INDEX] && (low[SHIFT] || (|(low & STICKY_MASK)));@up = (SHIFT > 0) && low[HALF_INDEX];
butterfly_wraps@mqr_fft_bf.v@wire [OUT_W:0] sum_re_sat = saturate(sum_re_scaled);@wire [OUT_W:0] sum_re_sat = {1'b0, sum_re_scaled[OUT_W-1:0]};
shift_one_high@mqr_fft_buffer.v@TARGET_2048 = 7'd50;@TARGET_2048 = 7'd52;
sat_all_carriers@mqr_fft.v@symbol_clip) ? flight_carrier_hot@symbol_clip) ? {NUM_CARRIERS{1'b1}}
stale_kept@mqr_fft_sched.v@(entry_valid_reg & ~entry_fresh)@{ENTRIES{1'b0}}
bank_conflict@mqr_fft_buffer.v@wire sample_direct = sample_take && !beat_bank_busy;@wire sample_direct = sample_take;
age_not_kept@mqr_fft_sched.v@older_reg[i] | (arrive & {ENTRIES{entry_valid_reg[i]}})@older_reg[i]
control_region_sparse@mqr_fft_occupancy.v@if (count_control_reg) begin@if (1'b0) begin
pair_read_late@mqr_fft_delay.v@[PAIR_ADDR_W-1:0] READ_LEAD = 2;@[PAIR_ADDR_W-1:0] READ_LEAD = 1;
twiddle_rounds_up@mqr_fft_tw.v@round_up = low[TW_FRAC-1] && (low[TW_FRAC] || (|low[TW_FRAC-2:0]));@round_up = low[TW_FRAC-1];
position_not_restored@mqr_fft_bf.v@(in_pos & ~PAIR_BIT) : out_pos_reg + 1'b1;@(in_pos & ~PAIR_BIT) : out_pos_reg;
input_shift_short@mqr_fft_buffer.v@{word_re[IQ_W-1]}}, word_re, 1'b0};@{word_re[IQ_W-1]}}, 1'b0, word_re};
read_fields_always@mqr_fft_sched.v@wire read_free = !read_valid_reg || read_done;@wire read_free = 1'b1;
token_wait_dropped@mqr_fft_sched.v@cand_token_reg ? {1'b0, cand_size_reg} - 1'b1 :@cand_token_reg ? {WAIT_W{1'b0}} :
"

killed=0
survived=0
while IFS='@' read -r name file from to; do
  [ -z "$name" ] && continue
  copy="$out/$name"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$copy/"
  if ! python3 - "$copy/rtl/$file" "$from" "$to" <<'PY'
import sys
path, old, new = sys.argv[1:]
text = open(path).read()
if old not in text:
    sys.exit("text not found in " + path)
open(path, "w").write(text.replace(old, new, 1))
PY
  then
    echo "$name: could not be applied"
    survived=$((survived + 1))
    continue
  fi
  if "$sim" "$out/$name.log" "$copy/dv/fft/tb_fft.f" tb_fft 1 "$copy/dv/fft/fft_ref.c" \
    "$copy/dv/model/mqr_model_fft.c" "-I$copy/dv/model" +define+MQR_FFT_BITEXACT; then
    echo "$name: survived"
    survived=$((survived + 1))
  else
    echo "$name: killed"
    killed=$((killed + 1))
  fi
done <<<"$mutants"

echo "$killed killed, $survived survived"
[ "$survived" -eq 0 ]
