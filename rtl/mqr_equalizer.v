`include "mqr_defs.vh"
`include "mqr_eq_defs.vh"

module mqr_equalizer #(
    parameter integer NUM_ANTENNAS = 4,
    parameter integer MAX_LAYERS   = 4
) (
    input wire clk,
    input wire rst_n,

    input wire cfg_input_en,
    input wire cfg_epoch,
    input wire [`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,

    input wire s_ch_valid,
    output wire s_ch_ready,
    input wire [NUM_ANTENNAS*`MQR_RE_W-1:0] s_ch_y,
    input wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] s_ch_y_exp,
    input wire [NUM_ANTENNAS*`MQR_MAX_PORTS*`MQR_RE_W-1:0] s_ch_h,
    input wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] s_ch_h_exp,
    input wire [`MQR_NOISE_W-1:0] s_ch_noise,
    input wire [`MQR_SC_W-1:0] s_ch_sc,
    input wire [`MQR_TAG_W-1:0] s_ch_tag,
    input wire s_ch_last,
    input wire s_ch_eos,
    input wire [`MQR_RE_LEFT_W-1:0] s_ch_left,

    output wire m_eq_valid,
    input wire m_eq_ready,
    output wire [MAX_LAYERS*2*`MQR_EQ_W-1:0] m_eq_sym,
    output wire [MAX_LAYERS*`MQR_SINR_W-1:0] m_eq_sinr,
    output wire [`MQR_SC_W-1:0] m_eq_sc,
    output wire [`MQR_TAG_W-1:0] m_eq_tag,
    output wire m_eq_last,
    output wire m_eq_eos,
    output wire [`MQR_RE_LEFT_W-1:0] m_eq_left,

    output wire eq_meas_valid,
    output wire [31:0] eq_meas_sinr,
    output wire eq_busy
);

  localparam integer RE_W = `MQR_RE_W;
  localparam integer CTX_W = `MQR_CTX_FIELD_W;
  localparam integer ACC_W = 40;
  localparam integer NUM_W = 42;
  localparam integer SYM_W = 2 * `MQR_EQ_W;

  // sideband of a beat, from the sequencer to the output fifo
  localparam integer SIDE_SC_LSB = 0;
  localparam integer SIDE_TAG_LSB = SIDE_SC_LSB + `MQR_SC_W;
  localparam integer SIDE_LAST_LSB = SIDE_TAG_LSB + `MQR_TAG_W;
  localparam integer SIDE_EOS_LSB = SIDE_LAST_LSB + 1;
  localparam integer SIDE_LEFT_LSB = SIDE_EOS_LSB + 1;
  localparam integer SIDE_NOISE_LSB = SIDE_LEFT_LSB + `MQR_RE_LEFT_W;
  localparam integer SIDE_ZERO_LSB = SIDE_NOISE_LSB + `MQR_NOISE_W;
  localparam integer SIDE_W = SIDE_ZERO_LSB + 1;
  localparam integer OUT_SIDE_W = SIDE_NOISE_LSB;
  localparam integer SOLVE_SIDE_W = OUT_SIDE_W + MAX_LAYERS;

  // mmse items
  localparam integer NOFF = MAX_LAYERS * (MAX_LAYERS - 1) / 2;
  localparam integer RE_INFO_W = `MQR_LAYER_W + `MQR_NOISE_W + 14 + OUT_SIDE_W;
  localparam integer ITEM_W = 3 + RE_W + 12 + RE_INFO_W;
  localparam integer TOP_LAYER_INT = MAX_LAYERS - 1;

  // output fifo: room for every re in flight at the mmse rate, from
  // acceptance to the fifo in items + 16 + solver latency cycles
  localparam integer SOLVE_LAT = `MQR_EQ_SOLVE_LAT(MAX_LAYERS);
  localparam integer NARROW_NEED = (NUM_ANTENNAS + 16 + SOLVE_LAT + 3) / 4 + 2;
  localparam integer WIDE_NEED = (MAX_LAYERS > 2) ? (2 * NUM_ANTENNAS + 16 + SOLVE_LAT + 7) / 8 + 2 : 0;
  localparam integer MMSE_NEED = (NARROW_NEED > WIDE_NEED) ? NARROW_NEED : WIDE_NEED;
  localparam integer FIFO_NEED = (MMSE_NEED > 32) ? MMSE_NEED : 32;

  // a power of two, so that no read can pass the end of the arrays
  function automatic integer pow2_ceil;
    input integer n;
    begin
      pow2_ceil = 1;
      while (pow2_ceil < n) begin
        pow2_ceil = pow2_ceil * 2;
      end
    end
  endfunction

  localparam integer FIFO_DEPTH = pow2_ceil(FIFO_NEED);
  localparam [`MQR_LAYER_W-1:0] TOP_LAYER = TOP_LAYER_INT[`MQR_LAYER_W-1:0];

  // epoch and drain
  reg  epoch_reg;
  wire flush = (epoch_reg != cfg_epoch);
  wire in_stale = !cfg_input_en || (`MQR_TAG_EPOCH(s_ch_tag) != cfg_epoch);

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= 1'b0;
    end else begin
      epoch_reg <= cfg_epoch;
    end
  end

  // input decode
  wire [CTX_W-1:0] in_ctx = ctx_table[`MQR_TAG_CTX(s_ch_tag)*CTX_W+:CTX_W];
  wire [`MQR_SCHEME_W-1:0] in_scheme = `MQR_CTX_SCHEME(in_ctx);
  wire [`MQR_PORTS_W-1:0] in_ports = `MQR_CTX_PORTS(in_ctx);
  wire in_spatial = (in_scheme == `MQR_SCHEME_CLSM) || (in_scheme == `MQR_SCHEME_OLSM);
  wire in_open_loop = (in_scheme == `MQR_SCHEME_OLSM);
  wire in_precoded = (in_ports == `MQR_PORTS_2) || (in_ports == `MQR_PORTS_4);
  wire in_mmse = !s_ch_eos && in_spatial && in_precoded;
  wire in_zero = s_ch_eos || (in_spatial && !in_precoded);
  wire [`MQR_LAYER_W-1:0] in_layers_field = `MQR_CTX_LAYERS(in_ctx);
  wire [`MQR_LAYER_W-1:0] in_layers;

  generate
    if (MAX_LAYERS < 4) begin : g_layer_limit
      assign in_layers = (in_layers_field > TOP_LAYER) ? TOP_LAYER : in_layers_field;
    end else begin : g_layer_all
      assign in_layers = in_layers_field;
    end
  endgenerate

  wire in_txdiv = (in_scheme == `MQR_SCHEME_TXDIV);
  wire in_pair = !in_zero && in_txdiv && ((in_ports == `MQR_PORTS_2) || (in_ports == `MQR_PORTS_4));
  wire in_fstd = (in_ports == `MQR_PORTS_4);
  wire [SIDE_W-1:0] in_side = {
    in_zero, s_ch_noise, s_ch_left, s_ch_eos, s_ch_last, s_ch_tag, s_ch_sc
  };

  // acceptance
  wire seq_free;
  wire seq_active;
  wire mseq_free;
  wire in_grant;
  wire order_pending;

  assign s_ch_ready = rst_n && !flush && (in_stale || in_grant);

  wire in_accept = s_ch_valid && s_ch_ready && !in_stale;
  wire in_keep = in_accept && !in_mmse;
  wire in_keep_mmse = in_accept && in_mmse;

  // antenna sequencer and complex mac
  wire beat_valid;
  wire [2*ACC_W-1:0] beat_c1;
  wire [2*ACC_W-1:0] beat_c2;
  wire [ACC_W-1:0] beat_g;
  wire beat_pair;
  wire beat_second;
  wire signed [6:0] beat_xe;
  wire signed [6:0] beat_ge;
  wire [SIDE_W-1:0] beat_side;

  mqr_eq_sfbc_seq #(
      .NUM_ANTENNAS(NUM_ANTENNAS),
      .ACC_W       (ACC_W),
      .SIDE_W      (SIDE_W)
  ) u_sfbc_seq (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush),
      .in_keep    (in_keep),
      .in_eos     (s_ch_eos),
      .in_zero    (in_zero),
      .in_pair    (in_pair),
      .in_fstd    (in_fstd),
      .in_y       (s_ch_y),
      .in_y_exp   (s_ch_y_exp),
      .in_h       (s_ch_h),
      .in_h_exp   (s_ch_h_exp),
      .in_side    (in_side),
      .seq_free   (seq_free),
      .seq_active (seq_active),
      .beat_valid (beat_valid),
      .beat_c1    (beat_c1),
      .beat_c2    (beat_c2),
      .beat_g     (beat_g),
      .beat_pair  (beat_pair),
      .beat_second(beat_second),
      .beat_xe    (beat_xe),
      .beat_ge    (beat_ge),
      .beat_side  (beat_side)
  );

  // sfbc pairs
  wire item_valid;
  wire [2*NUM_W-1:0] item_n;
  wire signed [7:0] item_xn;
  wire [NUM_W-2:0] item_d;
  wire signed [7:0] item_ed;
  wire [SIDE_W-1:0] item_side;

  mqr_eq_pair #(
      .ACC_W (ACC_W),
      .SIDE_W(SIDE_W),
      .NUM_W (NUM_W)
  ) u_pair (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush),
      .beat_valid (beat_valid),
      .beat_pair  (beat_pair),
      .beat_second(beat_second),
      .beat_c1    (beat_c1),
      .beat_c2    (beat_c2),
      .beat_g     (beat_g),
      .beat_xe    (beat_xe),
      .beat_ge    (beat_ge),
      .beat_side  (beat_side),
      .item_valid (item_valid),
      .item_n     (item_n),
      .item_xn    (item_xn),
      .item_d     (item_d),
      .item_ed    (item_ed),
      .item_side  (item_side)
  );

  // division and sinr
  wire scaled_valid;
  wire [SYM_W-1:0] scaled_sym;
  wire [`MQR_SINR_W-1:0] scaled_sinr;
  wire [SIDE_W-1:0] scaled_side;

  mqr_eq_scale #(
      .NUM_W (NUM_W),
      .SIDE_W(SIDE_W)
  ) u_scale (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (flush),
      .item_valid(item_valid),
      .item_zero (item_side[SIDE_ZERO_LSB]),
      .item_n    (item_n),
      .item_xn   (item_xn),
      .item_d    (item_d),
      .item_ed   (item_ed),
      .item_noise(item_side[SIDE_NOISE_LSB+:`MQR_NOISE_W]),
      .item_side (item_side),
      .out_valid (scaled_valid),
      .out_sym   (scaled_sym),
      .out_sinr  (scaled_sinr),
      .out_side  (scaled_side)
  );

  // mmse items
  wire mmse_item_valid;
  wire [`MQR_PRECODE_ADDR_W-1:0] mmse_item_address;
  wire [`MQR_MAX_PORTS*RE_W-1:0] mmse_item_h;
  wire [ITEM_W-1:0] mmse_item_side;

  mqr_eq_mmse_seq #(
      .NUM_ANTENNAS(NUM_ANTENNAS),
      .SIDE_W      (OUT_SIDE_W)
  ) u_mmse_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (flush),
      .in_keep      (in_keep_mmse),
      .in_restart   (in_accept && s_ch_eos),
      .in_open_loop (in_open_loop),
      .in_four_ports(in_fstd),
      .in_layers    (in_layers),
      .in_pmi       (`MQR_CTX_PMI(in_ctx)),
      .in_y         (s_ch_y),
      .in_y_exp     (s_ch_y_exp),
      .in_h         (s_ch_h),
      .in_h_exp     (s_ch_h_exp),
      .in_noise     (s_ch_noise),
      .in_side      (in_side[OUT_SIDE_W-1:0]),
      .seq_free     (mseq_free),
      .item_valid   (mmse_item_valid),
      .item_address (mmse_item_address),
      .item_h       (mmse_item_h),
      .item_side    (mmse_item_side)
  );

  // effective channel
  wire heff_valid;
  wire [2*`MQR_EQ_HEFF_RE_W-1:0] heff;
  wire [ITEM_W-1:0] heff_side;

  mqr_eq_precode #(
      .ITEM_W(ITEM_W)
  ) u_precode (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (flush),
      .item_valid  (mmse_item_valid),
      .item_address(mmse_item_address),
      .item_h      (mmse_item_h),
      .item_side   (mmse_item_side),
      .heff_valid  (heff_valid),
      .heff        (heff),
      .heff_side   (heff_side)
  );

  wire [RE_INFO_W-1:0] heff_info = heff_side[ITEM_W-1-:RE_INFO_W];

  // gram matrix and matched filter
  wire gram_valid;
  wire [`MQR_LAYER_W-1:0] gram_layers;
  wire [MAX_LAYERS*`MQR_GRAM_W-1:0] gram_a_diag;
  wire [NOFF*2*`MQR_GRAM_W-1:0] gram_a_off;
  wire signed [`MQR_GRAM_EXP_W-1:0] gram_a_exp;
  wire [MAX_LAYERS*2*`MQR_GRAM_W-1:0] gram_z;
  wire signed [`MQR_GRAM_EXP_W-1:0] gram_z_exp;
  wire [9:0] gram_sigma_mant;
  wire signed [`MQR_GRAM_EXP_W-1:0] gram_sigma_exp;
  wire [MAX_LAYERS-1:0] gram_void;
  wire [OUT_SIDE_W-1:0] gram_side;

  mqr_eq_gram #(
      .MAX_LAYERS(MAX_LAYERS),
      .SIDE_W    (OUT_SIDE_W)
  ) u_gram (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (flush),
      .item_valid       (heff_valid),
      .item_first       (heff_side[0]),
      .item_last        (heff_side[1]),
      .item_half        (heff_side[2]),
      .item_heff        (heff),
      .item_y           (heff_side[3+:RE_W]),
      .item_cross_shift (heff_side[3+RE_W+:6]),
      .item_energy_shift(heff_side[3+RE_W+6+:6]),
      .item_layers      (heff_info[0+:`MQR_LAYER_W]),
      .item_noise       (heff_info[`MQR_LAYER_W+:`MQR_NOISE_W]),
      .item_xe          (heff_info[`MQR_LAYER_W+`MQR_NOISE_W+:7]),
      .item_ge          (heff_info[`MQR_LAYER_W+`MQR_NOISE_W+7+:7]),
      .item_side        (heff_info[RE_INFO_W-1-:OUT_SIDE_W]),
      .out_valid        (gram_valid),
      .out_layers       (gram_layers),
      .out_a_diag       (gram_a_diag),
      .out_a_off        (gram_a_off),
      .out_a_exp        (gram_a_exp),
      .out_z            (gram_z),
      .out_z_exp        (gram_z_exp),
      .out_sigma_mant   (gram_sigma_mant),
      .out_sigma_exp    (gram_sigma_exp),
      .out_void         (gram_void),
      .out_side         (gram_side)
  );

  // mmse solution
  wire solve_valid;
  wire [`MQR_LAYER_W-1:0] solve_layers;
  wire [MAX_LAYERS*SYM_W-1:0] solve_sym;
  wire [MAX_LAYERS*`MQR_SINR_W-1:0] solve_sinr;
  wire [SOLVE_SIDE_W-1:0] solve_side_void;

  // the solver has no clear, so an epoch change resets its valid pipe
  wire solve_rst_n = rst_n && !flush;

  mqr_eq_solve #(
      .MAX_LAYERS(MAX_LAYERS),
      .SIDE_W    (SOLVE_SIDE_W)
  ) u_solve (
      .clk         (clk),
      .rst_n       (solve_rst_n),
      .s_valid     (gram_valid),
      .s_layers    (gram_layers),
      .s_a_diag    (gram_a_diag),
      .s_a_off     (gram_a_off),
      .s_a_exp     (gram_a_exp),
      .s_z         (gram_z),
      .s_z_exp     (gram_z_exp),
      .s_sigma_mant(gram_sigma_mant),
      .s_sigma_exp (gram_sigma_exp),
      .s_side      ({gram_void, gram_side}),
      .m_valid     (solve_valid),
      .m_layers    (solve_layers),
      .m_x         (solve_sym),
      .m_sinr      (solve_sinr),
      .m_side      (solve_side_void)
  );

  // void layers leave with zero symbol and sinr
  wire [OUT_SIDE_W-1:0] solve_side = solve_side_void[0+:OUT_SIDE_W];
  wire [MAX_LAYERS-1:0] solve_void = solve_side_void[OUT_SIDE_W+:MAX_LAYERS];
  wire [MAX_LAYERS*SYM_W-1:0] kept_sym;
  wire [MAX_LAYERS*`MQR_SINR_W-1:0] kept_sinr;

  genvar v;
  generate
    for (v = 0; v < MAX_LAYERS; v = v + 1) begin : g_void
      assign kept_sym[v*SYM_W+:SYM_W] = solve_void[v] ? {SYM_W{1'b0}} : solve_sym[v*SYM_W+:SYM_W];
      assign kept_sinr[v*`MQR_SINR_W+:`MQR_SINR_W] =
          solve_void[v] ? {`MQR_SINR_W{1'b0}} : solve_sinr[v*`MQR_SINR_W+:`MQR_SINR_W];
    end
  endgenerate

  // output fifo, both paths
  wire [OUT_SIDE_W-1:0] out_side;

  mqr_eq_order #(
      .MAX_LAYERS(MAX_LAYERS),
      .SIDE_W    (OUT_SIDE_W),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (flush),
      .in_mmse   (in_mmse),
      .in_accept (in_accept),
      .sfbc_free (seq_free),
      .mmse_free (mseq_free),
      .in_grant  (in_grant),
      .pending   (order_pending),
      .sfbc_valid(scaled_valid),
      .sfbc_sym  (scaled_sym),
      .sfbc_sinr (scaled_sinr),
      .sfbc_side (scaled_side[OUT_SIDE_W-1:0]),
      .mmse_valid(solve_valid),
      .mmse_sym  (kept_sym),
      .mmse_sinr (kept_sinr),
      .mmse_side (solve_side),
      .m_valid   (m_eq_valid),
      .m_ready   (m_eq_ready),
      .m_sym     (m_eq_sym),
      .m_sinr    (m_eq_sinr),
      .m_side    (out_side)
  );

  assign m_eq_sc   = out_side[SIDE_SC_LSB+:`MQR_SC_W];
  assign m_eq_tag  = out_side[SIDE_TAG_LSB+:`MQR_TAG_W];
  assign m_eq_last = out_side[SIDE_LAST_LSB];
  assign m_eq_eos  = out_side[SIDE_EOS_LSB];
  assign m_eq_left = out_side[SIDE_LEFT_LSB+:`MQR_RE_LEFT_W];

  wire [`MQR_SINR_W-1:0] out_sinr0 = m_eq_sinr[0+:`MQR_SINR_W];

  // subframe sinr sum
  reg [31:0] sinr_sum_reg;
  reg meas_valid_reg;
  reg [31:0] meas_sinr_reg;
  wire out_take = m_eq_valid && m_eq_ready && (`MQR_TAG_EPOCH(m_eq_tag) == cfg_epoch);
  wire [32:0] sinr_sum_next = {1'b0, sinr_sum_reg} + {17'd0, out_sinr0};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sinr_sum_reg   <= 32'd0;
      meas_valid_reg <= 1'b0;
      meas_sinr_reg  <= 32'd0;
    end else begin
      meas_valid_reg <= out_take && m_eq_eos;
      if (out_take && m_eq_eos) begin
        meas_sinr_reg <= sinr_sum_reg;
        sinr_sum_reg  <= 32'd0;
      end else if (out_take) begin
        sinr_sum_reg <= sinr_sum_next[32] ? 32'hffff_ffff : sinr_sum_next[31:0];
      end
    end
  end

  assign eq_meas_valid = meas_valid_reg;
  assign eq_meas_sinr = meas_sinr_reg;
  assign eq_busy = seq_active || order_pending || m_eq_valid;

endmodule
