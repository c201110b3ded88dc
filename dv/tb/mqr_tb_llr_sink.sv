module mqr_tb_llr_sink #(
    parameter int CARRIERS = 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [               63:0] tdata,
    input  logic [                7:0] tkeep,
    input  logic                       tlast,
    input  logic [`MQR_LLR_USER_W-1:0] tuser,
    input  logic                       tvalid,
    output logic                       tready
);
  import mqr_tb_pkg::*;

  int drop_percent = 10;
  int hold_ready_low;
  int hold_ready_high;
  int errors;
  longint cycle;

  beat_t expected[CARRIERS][$];
  int expected_subframes[CARRIERS];
  int group_open[CARRIERS];
  int beats_seen;
  int groups_seen;
  longint last_llr_cycle[CARRIERS][int];
  int completed[CARRIERS][$];

  // sign statistics per modulation
  longint bits_checked[4];
  longint bit_errors[4];
  longint bits_unchecked;
  longint zero_llrs;

  // every checked beat with its bits and LLRs, when the testbench opens it
  int dump_file = 0;

  // previous cycle for the stream rules
  logic stalled;
  logic [63:0] held_data;
  logic [7:0] held_keep;
  logic held_last;
  logic [`MQR_LLR_USER_W-1:0] held_user;
  logic reset_seen_last = 0;

  initial tready = 0;

  function automatic void error_case(string what);
    errors++;
    if (errors <= 20)
      $error("llr sink, cycle %0d, beat %0d: %s", cycle, beats_seen, what);
  endfunction

  // queue every beat of a subframe's symbols 0 to nsym - 1 from the transmitter's record
  function automatic void expect_subframe(int carrier, chandle tx, int seq, int modulation[2], bit check_signs,
                                          int nsym = 14);
    int groups = mqr_tx_dpi_groups(tx, seq);
    int sf = mqr_tx_dpi_sf(tx, seq);
    int sym, sc, layers, bits, nbits, next_sym;
    int kept[$];
    for (int index = 0; index < groups; index++) begin
      if (mqr_tx_dpi_group(tx, seq, index, sym, sc, layers, bits, nbits) != 0)
        error_case($sformatf("record %0d group %0d missing", seq, index));
      else if (sym < nsym) kept.push_back(index);
    end
    for (int k = 0; k < kept.size(); k++) begin
      void'(mqr_tx_dpi_group(tx, seq, kept[k], sym, sc, layers, bits, nbits));
      next_sym = -1;
      if (k + 1 < kept.size()) begin
        int s2, sc2, l2, b2, n2;
        void'(mqr_tx_dpi_group(tx, seq, kept[k + 1], s2, sc2, l2, b2, n2));
        next_sym = s2;
      end
      for (int layer = 0; layer < layers; layer++) begin
        beat_t beat;
        beat.seq = seq;
        beat.sf = sf;
        beat.sym = sym;
        beat.layer = layer;
        beat.layers = layers;
        beat.nbits = (nbits >> (4 * layer)) & 'hF;
        beat.bits = (bits >> (8 * layer)) & 'hFF;
        beat.group_end = (layer == layers - 1);
        beat.tlast = beat.group_end && (next_sym != sym);
        beat.subframe_end = beat.group_end && (k == kept.size() - 1);
        beat.check_signs = check_signs;
        // the codeword of the layer, 3GPP TS 36.211 section 6.3.3.2
        beat.modulation = modulation[(layers == 4 ? layer > 1 : layer > 0) ? 1 : 0];
        expected[carrier].push_back(beat);
      end
    end
    if (kept.size() > 0) expected_subframes[carrier]++;
  endfunction

  // drop what a drain or reset may cut short; a group must never be cut
  function automatic int flush(int carrier);
    int dropped = expected[carrier].size();
    if (group_open[carrier] != 0)
      error_case($sformatf("carrier %0d group cut after %0d beats", carrier, group_open[carrier]));
    expected[carrier].delete();
    expected_subframes[carrier] = 0;
    group_open[carrier] = 0;
    return dropped;
  endfunction

  function automatic int pending(int carrier);
    return expected[carrier].size();
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || reset_seen_last) begin
      // outputs are known from the cycle after the first reset edge
      if (tvalid !== 1'b0 && reset_seen_last) error_case("tvalid high in reset or in the first cycle after it");
      stalled <= 0;
    end else begin
      if (stalled) begin
        if (!tvalid) error_case("tvalid dropped before tready");
        else if (tdata !== held_data || tkeep !== held_keep || tlast !== held_last || tuser !== held_user)
          error_case("beat changed while stalled");
      end
      if (tvalid && tready) check_beat();
      stalled <= tvalid && !tready;
      held_data <= tdata;
      held_keep <= tkeep;
      held_last <= tlast;
      held_user <= tuser;
    end
    reset_seen_last <= !rst_n;

    if (hold_ready_low > 0) begin
      tready <= 0;
      hold_ready_low <= hold_ready_low - 1;
    end else if (hold_ready_high > 0) begin
      tready <= 1;
      hold_ready_high <= hold_ready_high - 1;
    end else begin
      tready <= rst_n && ($urandom_range(99) >= drop_percent);
    end
  end

  task automatic check_beat();
    int carrier = tuser[`MQR_LLR_USER_CARRIER_LSB];
    int sf = tuser[`MQR_LLR_USER_SF_LSB+:4];
    int sym = tuser[`MQR_LLR_USER_SYM_LSB+:4];
    int layer = tuser[`MQR_LLR_USER_LAYER_LSB+:2];
    beat_t beat;
    beats_seen++;
    if (^{tdata, tkeep, tlast, tuser} === 1'bx) begin
      error_case("unknown bits in an accepted beat");
      return;
    end
    if (carrier >= CARRIERS) begin
      error_case($sformatf("carrier %0d not built", carrier));
      return;
    end
    for (int other = 0; other < CARRIERS; other++)
      if (other != carrier && group_open[other] != 0)
        error_case($sformatf("carrier %0d beat inside an open group of carrier %0d", carrier, other));
    if (expected[carrier].size() == 0) begin
      error_case($sformatf("unexpected beat carrier %0d sf %0d sym %0d layer %0d", carrier, sf, sym, layer));
      return;
    end
    beat = expected[carrier].pop_front();
    if (sf != beat.sf || sym != beat.sym || layer != beat.layer)
      error_case($sformatf("carrier %0d: got sf %0d sym %0d layer %0d, expected sf %0d sym %0d layer %0d (seq %0d)",
                           carrier, sf, sym, layer, beat.sf, beat.sym, beat.layer, beat.seq));
    if (tkeep !== 8'((1 << beat.nbits) - 1))
      error_case($sformatf("tkeep %02x for %0d bits", tkeep, beat.nbits));
    if (tlast !== beat.tlast)
      error_case($sformatf("tlast %0d, expected %0d (sf %0d sym %0d)", tlast, beat.tlast, beat.sf, beat.sym));
    for (int i = 0; i < 8; i++) begin
      logic signed [7:0] llr = tdata[8*i+:8];
      if (i >= beat.nbits) begin
        if (llr != 0) error_case($sformatf("byte %0d beyond the modulation is %0d", i, llr));
      end else begin
        if (llr == -128) error_case($sformatf("LLR %0d is -128, outside -127 to 127", i));
        if (beat.check_signs) begin
          bits_checked[beat.modulation]++;
          // positive means bit 0
          if (beat.bits[i] ? (llr >= 0) : (llr <= 0)) bit_errors[beat.modulation]++;
          if (llr == 0) zero_llrs++;
        end else begin
          bits_unchecked++;
        end
      end
    end
    if (dump_file != 0) begin
      $fwrite(dump_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d", carrier, beat.seq, beat.sf, beat.sym, beat.layer,
              beat.modulation, beat.nbits, beat.check_signs, beat.bits);
      for (int i = 0; i < 8; i++) $fwrite(dump_file, " %0d", $signed(tdata[8*i+:8]));
      $fwrite(dump_file, "\n");
    end
    group_open[carrier] = beat.group_end ? 0 : group_open[carrier] + 1;
    if (beat.group_end) groups_seen++;
    if (beat.subframe_end) begin
      last_llr_cycle[carrier][beat.seq] = cycle;
      completed[carrier].push_back(beat.seq);
      expected_subframes[carrier]--;
    end
  endtask

endmodule
