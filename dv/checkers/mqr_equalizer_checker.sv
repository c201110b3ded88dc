`include "mqr_defs.vh"
`include "mqr_eq_defs.vh"

module mqr_equalizer_checker #(
    parameter int MAX_LAYERS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic cfg_input_en,
    input logic cfg_epoch,
    input logic [`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,
    input logic s_ch_valid,
    input logic s_ch_ready,
    input logic [`MQR_NOISE_W-1:0] s_ch_noise,
    input logic [`MQR_TAG_W-1:0] s_ch_tag,
    input logic s_ch_eos,
    input logic in_stale,
    input logic seq_free,
    input logic m_eq_valid,
    input logic m_eq_ready,
    input logic [MAX_LAYERS*2*`MQR_EQ_W-1:0] m_eq_sym,
    input logic [MAX_LAYERS*`MQR_SINR_W-1:0] m_eq_sinr,
    input logic [`MQR_SC_W-1:0] m_eq_sc,
    input logic [`MQR_TAG_W-1:0] m_eq_tag,
    input logic m_eq_last,
    input logic m_eq_eos,
    input logic order_pending,
    input logic pair_late_valid,
    input logic pair_out0_valid,
    input logic pair_out1_valid,
    input logic pair_deferred,
    input logic beat_valid,
    input logic eq_busy,
    input logic heff_valid,
    input logic heff_first,
    input logic heff_last,
    input logic heff_half,
    input logic [5:0] heff_shift,
    input logic [2*`MQR_EQ_HEFF_RE_W-1:0] heff,
    input logic gram_valid,
    input logic [`MQR_LAYER_W-1:0] gram_layers,
    input logic [MAX_LAYERS-1:0] gram_void,
    input logic [MAX_LAYERS*`MQR_GRAM_W-1:0] gram_a_diag,
    input logic [MAX_LAYERS*(MAX_LAYERS-1)*`MQR_GRAM_W-1:0] gram_a_off,
    input logic [MAX_LAYERS*2*`MQR_GRAM_W-1:0] gram_z,
    input logic solve_valid,
    input logic [MAX_LAYERS-1:0] solve_void,
    input logic [MAX_LAYERS*2*`MQR_EQ_W-1:0] kept_sym,
    input logic [MAX_LAYERS*`MQR_SINR_W-1:0] kept_sinr
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // nothing is taken in reset
  ch_ready_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_ch_ready);

  // output stream holds under backpressure
  eq_hold :
  assert property (m_eq_valid && !m_eq_ready |=> m_eq_valid);
  eq_stable :
  assert property (m_eq_valid && !m_eq_ready |=> $stable(
      {m_eq_sym, m_eq_sinr, m_eq_sc, m_eq_tag, m_eq_last, m_eq_eos}
  ));

  // a token carries no symbol
  token_empty :
  assert property (m_eq_valid && m_eq_eos |-> (m_eq_sym == '0) && (m_eq_sinr == '0));

  // a beat is taken only when the sequencer frees up
  accept_when_free :
  assert property (s_ch_valid && s_ch_ready && !in_stale |-> seq_free);
  flush_blocks_input :
  assert property (flush |-> !s_ch_ready);

  // the pair stage emits one item per cycle
  pair_late_alone :
  assert property (pair_late_valid |-> !pair_out0_valid && !pair_out1_valid);
  pair_deferred_alone :
  assert property (pair_deferred |-> !beat_valid);

  // input rules of the ch stream
  logic [`MQR_CTX_FIELD_W-1:0] ch_field;
  logic [`MQR_CTX_W-1:0] ch_ctx;
  logic ch_live;
  logic ch_paired;
  logic seen_epoch;
  logic subframe_open;
  logic [1:0] ch_mode;
  logic [1:0] subframe_mode;
  logic pair_open;
  logic [`MQR_SYM_W-1:0] pair_sym;
  logic [`MQR_NOISE_W-1:0] pair_noise;
  logic subframe_held;
  logic pair_held;

  assign ch_ctx = `MQR_TAG_CTX(s_ch_tag);
  assign ch_field = ctx_table[ch_ctx*`MQR_CTX_FIELD_W+:`MQR_CTX_FIELD_W];
  assign ch_live = s_ch_valid && cfg_input_en && (`MQR_TAG_EPOCH(s_ch_tag) == cfg_epoch);
  assign ch_paired = (`MQR_CTX_SCHEME(ch_field) == `MQR_SCHEME_TXDIV) &&
      (`MQR_CTX_PORTS(ch_field) == `MQR_PORTS_2 || `MQR_CTX_PORTS(ch_field) == `MQR_PORTS_4);

  // mode of the beat: 0 mrc, 1 sfbc, 2 sfbc-fstd, 3 mmse
  assign ch_mode = (`MQR_CTX_SCHEME(ch_field) == `MQR_SCHEME_CLSM ||
                    `MQR_CTX_SCHEME(ch_field) == `MQR_SCHEME_OLSM) ? 2'd3 :
      !ch_paired ? 2'd0 : (`MQR_CTX_PORTS(ch_field) == `MQR_PORTS_4) ? 2'd2 : 2'd1;

  // an epoch change closes the subframe and the pair in the cycle it is seen
  assign subframe_held = subframe_open && (cfg_epoch == seen_epoch);
  assign pair_held = pair_open && (cfg_epoch == seen_epoch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_epoch <= cfg_epoch;
      subframe_open <= 1'b0;
      pair_open <= 1'b0;
    end else begin
      seen_epoch <= cfg_epoch;
      subframe_open <= subframe_held;
      pair_open <= pair_held;
      if (ch_live && s_ch_ready) begin
        subframe_open <= !s_ch_eos;
        subframe_mode <= ch_mode;
        pair_open <= !s_ch_eos && ch_paired && !pair_held;
        pair_sym <= `MQR_TAG_SYM(s_ch_tag);
        pair_noise <= s_ch_noise;
      end
    end
  end

  ch_one_mode :
  assert property (ch_live && !s_ch_eos && subframe_held |-> ch_mode == subframe_mode);
  ch_pair_before_token :
  assert property (ch_live && s_ch_eos |-> !pair_held);
  ch_pair_one_symbol :
  assert property (ch_live && !s_ch_eos && pair_held |-> `MQR_TAG_SYM(s_ch_tag) == pair_sym);
  ch_pair_noise :
  assert property (ch_live && !s_ch_eos && pair_held |-> s_ch_noise == pair_noise);

  busy_covers :
  assert property (order_pending || m_eq_valid |-> eq_busy);

  // void rule: a layer is void exactly when every antenna's energy term,
  // shifted to the exponent of the gram sum, is zero. the flags of each re
  // are formed here from the heff items and wait in order for the gram output
  localparam int HW = `MQR_EQ_HEFF_W;
  localparam int VOID_DEPTH = 8;

  logic [3:0] energy_seen;
  logic [3:0] item_energy;
  logic [3:0] re_energy;
  logic [3:0] energy_queue[VOID_DEPTH];
  logic [$clog2(VOID_DEPTH):0] queue_count;
  logic [$clog2(VOID_DEPTH)-1:0] queue_head;
  logic [$clog2(VOID_DEPTH)-1:0] queue_tail;
  logic [MAX_LAYERS-1:0] expected_void;

  function automatic logic layer_energy(input logic [`MQR_EQ_HEFF_RE_W-1:0] value,
                                        input logic [5:0] shift);
    logic signed [2*HW+1:0] part_i;
    logic signed [2*HW+1:0] part_q;
    logic signed [2*HW+1:0] energy;
    part_i = $signed(value[0+:HW]);
    part_q = $signed(value[HW+:HW]);
    energy = part_i * part_i + part_q * part_q;
    return (energy >>> shift) != '0;
  endfunction

  // the first item of each layer pair (antenna 0) opens its two layers
  always_comb begin
    item_energy = 4'b0000;
    item_energy[{heff_half, 1'b0}] = layer_energy(heff[0+:`MQR_EQ_HEFF_RE_W], heff_shift);
    item_energy[{heff_half, 1'b1}] = layer_energy(heff[`MQR_EQ_HEFF_RE_W+:`MQR_EQ_HEFF_RE_W], heff_shift);
    re_energy = energy_seen;
    if (heff_first) begin
      re_energy[{heff_half, 1'b0}] = 1'b0;
      re_energy[{heff_half, 1'b1}] = 1'b0;
    end
    re_energy = re_energy | item_energy;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      expected_void[l] = (l <= int'(gram_layers)) && !energy_queue[queue_head][l];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      queue_count <= '0;
      queue_head  <= '0;
      queue_tail  <= '0;
      energy_seen <= 4'b0000;
    end else begin
      if (heff_valid) begin
        energy_seen <= re_energy;
        if (heff_last) begin
          energy_queue[queue_tail] <= re_energy;
          queue_tail <= queue_tail + 1'b1;
        end
      end
      if (gram_valid) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_count <= queue_count + (heff_valid && heff_last) - gram_valid;
    end
  end

  void_queue_bounded :
  assert property (disable iff (!rst_n || flush) queue_count <= VOID_DEPTH);
  void_re_known :
  assert property (disable iff (!rst_n || flush) gram_valid |-> queue_count != 0);
  void_rule :
  assert property (disable iff (!rst_n || flush) gram_valid |-> gram_void == expected_void);

  // the solver words of a void layer: the largest diagonal, no coupling, no z
  localparam int GW = `MQR_GRAM_W;

  for (genvar v = 0; v < MAX_LAYERS; v++) begin : g_void_words
    void_words :
    assert property (disable iff (!rst_n || flush) gram_valid && gram_void[v] |->
        (gram_a_diag[v*GW+:GW] == {1'b0, {(GW - 1) {1'b1}}}) && (gram_z[v*2*GW+:2*GW] == '0));
    for (genvar c = 0; c < v; c++) begin : g_void_off
      localparam int INDEX = v * (v - 1) / 2 + c;
      void_coupling :
      assert property (disable iff (!rst_n || flush) gram_valid && (gram_void[v] || gram_void[c]) |->
          gram_a_off[INDEX*2*GW+:2*GW] == '0);
    end
  end

  // a void layer leaves with zero symbol and sinr
  for (genvar v = 0; v < MAX_LAYERS; v++) begin : g_void_zero
    void_zero :
    assert property (solve_valid && solve_void[v] |->
        (kept_sym[v*2*`MQR_EQ_W+:2*`MQR_EQ_W] == '0) && (kept_sinr[v*`MQR_SINR_W+:`MQR_SINR_W] == '0));
  end

  void_seen :
  cover property (gram_valid && (gram_void != '0));

  sfbc_pair_emitted :
  cover property (pair_out0_valid && pair_out1_valid);

endmodule

bind mqr_equalizer mqr_equalizer_checker #(
    .MAX_LAYERS(MAX_LAYERS)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .cfg_input_en   (cfg_input_en),
    .cfg_epoch      (cfg_epoch),
    .ctx_table      (ctx_table),
    .s_ch_valid     (s_ch_valid),
    .s_ch_ready     (s_ch_ready),
    .s_ch_noise     (s_ch_noise),
    .s_ch_tag       (s_ch_tag),
    .s_ch_eos       (s_ch_eos),
    .in_stale       (in_stale),
    .seq_free       (seq_free),
    .m_eq_valid     (m_eq_valid),
    .m_eq_ready     (m_eq_ready),
    .m_eq_sym       (m_eq_sym),
    .m_eq_sinr      (m_eq_sinr),
    .m_eq_sc        (m_eq_sc),
    .m_eq_tag       (m_eq_tag),
    .m_eq_last      (m_eq_last),
    .m_eq_eos       (m_eq_eos),
    .order_pending  (order_pending),
    .pair_late_valid(u_pair.late_valid_reg),
    .pair_out0_valid(u_pair.out0_valid_reg),
    .pair_out1_valid(u_pair.out1_valid_reg),
    .pair_deferred  (u_pair.deferred_reg),
    .beat_valid     (beat_valid),
    .eq_busy        (eq_busy),
    .heff_valid     (heff_valid),
    .heff_first     (heff_side[0]),
    .heff_last      (heff_side[1]),
    .heff_half      (heff_side[2]),
    .heff_shift     (heff_side[3+`MQR_RE_W+6+:6]),
    .heff           (heff),
    .gram_valid     (gram_valid),
    .gram_layers    (gram_layers),
    .gram_void      (gram_void),
    .gram_a_diag    (gram_a_diag),
    .gram_a_off     (gram_a_off),
    .gram_z         (gram_z),
    .solve_valid    (solve_valid),
    .solve_void     (solve_void),
    .kept_sym       (kept_sym),
    .kept_sinr      (kept_sinr)
);
