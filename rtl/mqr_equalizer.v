`include "mqr_defs.vh"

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

  localparam integer NA = NUM_ANTENNAS;
  localparam integer NP = `MQR_MAX_PORTS;
  localparam integer RE_W = `MQR_RE_W;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer CTX_W = `MQR_CTX_FIELD_W;
  localparam integer ACC_W = 40;
  localparam integer NUM_W = 42;
  localparam integer ANT_W = (NA > 1) ? $clog2(NA) : 1;
  localparam integer LAST_ANT_INT = NA - 1;
  localparam [ANT_W-1:0] LAST_ANT = LAST_ANT_INT[ANT_W-1:0];
  localparam integer FIFO_DEPTH = 8;
  localparam integer LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam integer MAC_DELAY = 4;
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
  localparam integer OUT_W = OUT_SIDE_W + SYM_W + `MQR_SINR_W;

  // beat flags through the mac
  localparam integer BEAT_W = SIDE_W + 2 + 14;

  integer a;

  // epoch and drain
  reg epoch_reg;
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
  wire in_zero = s_ch_eos || in_spatial;
  wire in_txdiv = (in_scheme == `MQR_SCHEME_TXDIV);
  wire in_pair = !in_zero && in_txdiv && ((in_ports == `MQR_PORTS_2) || (in_ports == `MQR_PORTS_4));
  wire in_fstd = (in_ports == `MQR_PORTS_4);

  reg pair_second_reg;
  reg pair_odd_reg;
  reg [`MQR_PORT_W-1:0] in_port_a;
  reg [`MQR_PORT_W-1:0] in_port_b;

  always @(*) begin
    if (!in_pair) begin
      in_port_a = 2'd0;
      in_port_b = 2'd1;
    end else if (!in_fstd) begin
      in_port_a = 2'd0;
      in_port_b = 2'd1;
    end else if (pair_odd_reg) begin
      in_port_a = 2'd1;
      in_port_b = 2'd3;
    end else begin
      in_port_a = 2'd0;
      in_port_b = 2'd2;
    end
  end

  // beat exponents
  reg signed [6:0] in_xe;
  reg signed [6:0] in_ge;
  reg signed [6:0] cross_exp[0:NA-1];
  reg signed [6:0] energy_exp[0:NA-1];
  reg [NA*6-1:0] in_cross_shift;
  reg [NA*6-1:0] in_energy_shift;
  reg signed [7:0] diff;

  always @(*) begin
    for (a = 0; a < NA; a = a + 1) begin
      cross_exp[a] = $signed({s_ch_h_exp[a*EXP_W+EXP_W-1], s_ch_h_exp[a*EXP_W+:EXP_W]}) +
          $signed({s_ch_y_exp[a*EXP_W+EXP_W-1], s_ch_y_exp[a*EXP_W+:EXP_W]});
      energy_exp[a] = $signed({s_ch_h_exp[a*EXP_W+:EXP_W], 1'b0});
    end
    in_xe = cross_exp[0];
    in_ge = energy_exp[0];
    for (a = 1; a < NA; a = a + 1) begin
      if (cross_exp[a] > in_xe) begin
        in_xe = cross_exp[a];
      end
      if (energy_exp[a] > in_ge) begin
        in_ge = energy_exp[a];
      end
    end
    for (a = 0; a < NA; a = a + 1) begin
      diff = in_xe - cross_exp[a];
      in_cross_shift[a*6+:6] = (diff > 8'sd63) ? 6'd63 : diff[5:0];
      diff = in_ge - energy_exp[a];
      in_energy_shift[a*6+:6] = (diff > 8'sd63) ? 6'd63 : diff[5:0];
    end
  end

  // channels of the two ports used
  reg [NA*RE_W-1:0] in_h_a;
  reg [NA*RE_W-1:0] in_h_b;

  always @(*) begin
    for (a = 0; a < NA; a = a + 1) begin
      in_h_a[a*RE_W+:RE_W] = in_zero ? {RE_W{1'b0}} : s_ch_h[(a*NP+{30'd0, in_port_a})*RE_W+:RE_W];
      in_h_b[a*RE_W+:RE_W] = in_pair ? s_ch_h[(a*NP+{30'd0, in_port_b})*RE_W+:RE_W] : {RE_W{1'b0}};
    end
  end

  // credits for the output fifo
  reg [LEVEL_W-1:0] inflight_reg;
  wire [LEVEL_W-1:0] fifo_level;
  wire [LEVEL_W:0] committed = {1'b0, fifo_level} + {1'b0, inflight_reg};
  wire credit_ok = (committed < FIFO_DEPTH[LEVEL_W:0]);

  // antenna sequencer
  reg seq_active_reg;
  reg [ANT_W-1:0] ant_reg;
  wire seq_last = (ant_reg == LAST_ANT);
  wire seq_free = !seq_active_reg || seq_last;

  assign s_ch_ready = !flush && (in_stale || (seq_free && credit_ok));

  wire in_keep = s_ch_valid && s_ch_ready && !in_stale;
  wire out_written;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      seq_active_reg <= 1'b0;
      ant_reg <= {ANT_W{1'b0}};
      pair_second_reg <= 1'b0;
      pair_odd_reg <= 1'b0;
      inflight_reg <= {LEVEL_W{1'b0}};
    end else begin
      if (in_keep) begin
        seq_active_reg <= 1'b1;
        ant_reg <= {ANT_W{1'b0}};
      end else if (seq_active_reg) begin
        seq_active_reg <= !seq_last;
        ant_reg <= ant_reg + 1'b1;
      end
      if (in_keep) begin
        if (s_ch_eos) begin
          pair_second_reg <= 1'b0;
          pair_odd_reg <= 1'b0;
        end else if (in_pair) begin
          pair_second_reg <= !pair_second_reg;
          if (pair_second_reg) begin
            pair_odd_reg <= !pair_odd_reg;
          end
        end
      end
      inflight_reg <= inflight_reg + {{(LEVEL_W - 1) {1'b0}}, in_keep} - {{(LEVEL_W - 1) {1'b0}}, out_written};
    end
  end

  // beat held while its antennas pass the mac, antenna 0 at the bottom
  reg [NA*RE_W-1:0] hold_y_reg;
  reg [NA*RE_W-1:0] hold_h_a_reg;
  reg [NA*RE_W-1:0] hold_h_b_reg;
  reg [NA*6-1:0] hold_cross_shift_reg;
  reg [NA*6-1:0] hold_energy_shift_reg;
  reg [BEAT_W-1:0] hold_beat_reg;

  always @(posedge clk) begin
    if (in_keep) begin
      hold_y_reg <= s_ch_y;
      hold_h_a_reg <= in_h_a;
      hold_h_b_reg <= in_h_b;
      hold_cross_shift_reg <= in_cross_shift;
      hold_energy_shift_reg <= in_energy_shift;
      hold_beat_reg <= {
        in_xe,
        in_ge,
        pair_second_reg,
        in_pair,
        in_zero,
        s_ch_noise,
        s_ch_left,
        s_ch_eos,
        s_ch_last,
        s_ch_tag,
        s_ch_sc
      };
    end else if (seq_active_reg) begin
      hold_y_reg <= hold_y_reg >> RE_W;
      hold_h_a_reg <= hold_h_a_reg >> RE_W;
      hold_h_b_reg <= hold_h_b_reg >> RE_W;
      hold_cross_shift_reg <= hold_cross_shift_reg >> 6;
      hold_energy_shift_reg <= hold_energy_shift_reg >> 6;
    end
  end

  // complex mac over the antennas
  wire beat_valid;
  wire [2*ACC_W-1:0] beat_c1;
  wire [2*ACC_W-1:0] beat_c2;
  wire [ACC_W-1:0] beat_g;

  mqr_eq_mac #(
      .ACC_W(ACC_W)
  ) u_mac (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (flush),
      .item_valid  (seq_active_reg),
      .item_first  (ant_reg == {ANT_W{1'b0}}),
      .item_last   (seq_last),
      .y           (hold_y_reg[RE_W-1:0]),
      .h_a         (hold_h_a_reg[RE_W-1:0]),
      .h_b         (hold_h_b_reg[RE_W-1:0]),
      .cross_shift (hold_cross_shift_reg[5:0]),
      .energy_shift(hold_energy_shift_reg[5:0]),
      .beat_valid  (beat_valid),
      .c1          (beat_c1),
      .c2          (beat_c2),
      .g           (beat_g)
  );

  reg [BEAT_W-1:0] beat_pipe_reg[0:MAC_DELAY-1];
  integer k;

  always @(posedge clk) begin
    if (seq_active_reg && seq_last) begin
      beat_pipe_reg[0] <= hold_beat_reg;
    end
    for (k = 1; k < MAC_DELAY; k = k + 1) begin
      beat_pipe_reg[k] <= beat_pipe_reg[k-1];
    end
  end

  wire [BEAT_W-1:0] beat_flags = beat_pipe_reg[MAC_DELAY-1];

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
      .beat_pair  (beat_flags[SIDE_W]),
      .beat_second(beat_flags[SIDE_W+1]),
      .beat_c1    (beat_c1),
      .beat_c2    (beat_c2),
      .beat_g     (beat_g),
      .beat_xe    (beat_flags[SIDE_W+9+:7]),
      .beat_ge    (beat_flags[SIDE_W+2+:7]),
      .beat_side  (beat_flags[SIDE_W-1:0]),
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

  // output fifo
  wire fifo_in_ready;
  wire [OUT_W-1:0] fifo_out;

  assign out_written = scaled_valid;

  mqr_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(OUT_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(scaled_valid),
      .s_ready(fifo_in_ready),
      .s_data ({scaled_sinr, scaled_sym, scaled_side[OUT_SIDE_W-1:0]}),
      .m_valid(m_eq_valid),
      .m_ready(m_eq_ready),
      .m_data (fifo_out),
      .level  (fifo_level)
  );

  assign m_eq_sc   = fifo_out[SIDE_SC_LSB+:`MQR_SC_W];
  assign m_eq_tag  = fifo_out[SIDE_TAG_LSB+:`MQR_TAG_W];
  assign m_eq_last = fifo_out[SIDE_LAST_LSB];
  assign m_eq_eos  = fifo_out[SIDE_EOS_LSB];
  assign m_eq_left = fifo_out[SIDE_LEFT_LSB+:`MQR_RE_LEFT_W];

  wire [SYM_W-1:0] out_sym0 = fifo_out[OUT_SIDE_W+:SYM_W];
  wire [`MQR_SINR_W-1:0] out_sinr0 = fifo_out[OUT_SIDE_W+SYM_W+:`MQR_SINR_W];

  generate
    if (MAX_LAYERS > 1) begin : g_upper_layers
      assign m_eq_sym  = {{(MAX_LAYERS - 1) * SYM_W{1'b0}}, out_sym0};
      assign m_eq_sinr = {{(MAX_LAYERS - 1) * `MQR_SINR_W{1'b0}}, out_sinr0};
    end else begin : g_single_layer
      assign m_eq_sym  = out_sym0;
      assign m_eq_sinr = out_sinr0;
    end
  endgenerate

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
  assign eq_busy = seq_active_reg || (inflight_reg != {LEVEL_W{1'b0}}) || m_eq_valid;

endmodule
