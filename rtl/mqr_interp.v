`include "mqr_defs.vh"

module mqr_interp #(
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire cfg_input_en,
    input wire cfg_epoch,
    input wire [`MQR_CELL_ID_W-1:0] cfg_cell_id,
    input wire [`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,

    input wire s_re_valid,
    output wire s_re_ready,
    input wire [NUM_ANTENNAS*`MQR_RE_W-1:0] s_re_data,
    input wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] s_re_exp,
    input wire [`MQR_SC_W-1:0] s_re_sc,
    input wire [`MQR_TAG_W-1:0] s_re_tag,
    input wire s_re_last,
    input wire s_re_eos,
    input wire [`MQR_RE_LEFT_W-1:0] s_re_left,
    input wire [`MQR_MAX_PORTS*`MQR_EST_SLOT_W-1:0] s_re_est_slot,

    output wire est_rd_en,
    output wire [`MQR_PORT_W+`MQR_EST_SLOT_W+`MQR_CRS_IDX_W-1:0] est_rd_addr,
    input wire [NUM_ANTENNAS*`MQR_RE_W-1:0] est_rd_data,
    input wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] est_rd_exp,
    input wire [`MQR_NOISE_W-1:0] est_rd_noise,

    output wire m_ch_valid,
    input wire m_ch_ready,
    output wire [NUM_ANTENNAS*`MQR_RE_W-1:0] m_ch_y,
    output wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] m_ch_y_exp,
    output wire [NUM_ANTENNAS*`MQR_MAX_PORTS*`MQR_RE_W-1:0] m_ch_h,
    output wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] m_ch_h_exp,
    output wire [`MQR_NOISE_W-1:0] m_ch_noise,
    output wire [`MQR_SC_W-1:0] m_ch_sc,
    output wire [`MQR_TAG_W-1:0] m_ch_tag,
    output wire m_ch_last,
    output wire m_ch_eos,
    output wire [`MQR_RE_LEFT_W-1:0] m_ch_left,

    output wire ip_busy
);

  localparam integer NA = NUM_ANTENNAS;
  localparam integer NP = `MQR_MAX_PORTS;
  localparam integer RE_W = `MQR_RE_W;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer CRS_W = `MQR_CRS_IDX_W;
  localparam integer SLOT_W = `MQR_EST_SLOT_W;
  localparam integer NOISE_W = `MQR_NOISE_W;
  localparam integer CTX_W = `MQR_CTX_FIELD_W;
  localparam integer FIFO_DEPTH = 4;
  localparam integer LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam integer WEIGHT_W = 20;
  // the weights after the scaling by 1 / root two, 18 fraction bits
  localparam integer SCALED_W = WEIGHT_W + 2;
  // alpha * w is formed as two partial products of alpha (17 bits with its
  // zero sign bit) and the weight w (19 bits signed): alpha * w[18:10]
  // (signed) and alpha * w[9:0] (unsigned), 26 bits each
  localparam integer PART_W = 26;

  // beat sideband carried through the pipeline
  localparam integer SIDE_W = NA * RE_W + NA * EXP_W + `MQR_SC_W + `MQR_TAG_W + 2 + `MQR_RE_LEFT_W;
  localparam integer SIDE_Y_LSB = 0;
  localparam integer SIDE_YEXP_LSB = SIDE_Y_LSB + NA * RE_W;
  localparam integer SIDE_SC_LSB = SIDE_YEXP_LSB + NA * EXP_W;
  localparam integer SIDE_TAG_LSB = SIDE_SC_LSB + `MQR_SC_W;
  localparam integer SIDE_LAST_LSB = SIDE_TAG_LSB + `MQR_TAG_W;
  localparam integer SIDE_EOS_LSB = SIDE_LAST_LSB + 1;
  localparam integer SIDE_LEFT_LSB = SIDE_EOS_LSB + 1;

  localparam integer OUT_W = SIDE_W + NA * NP * RE_W + NA * EXP_W + NOISE_W;

  genvar ga;
  genvar gp;
  integer p;

  // epoch and drain
  reg epoch_reg;
  wire flush = (epoch_reg != cfg_epoch);

  // input skid, so that s_re_ready comes from a register
  localparam integer IN_W = SIDE_W + NP * SLOT_W;

  wire in_valid;
  wire in_ready;
  wire [IN_W-1:0] in_beat;

  mqr_skid #(
      .WIDTH(IN_W)
  ) u_in_skid (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .s_valid(s_re_valid),
      .s_ready(s_re_ready),
      .s_data({
        s_re_est_slot, s_re_left, s_re_eos, s_re_last, s_re_tag, s_re_sc, s_re_exp, s_re_data
      }),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data(in_beat)
  );

  wire [SIDE_W-1:0] in_side = in_beat[SIDE_W-1:0];
  wire [NP*SLOT_W-1:0] in_est_slot = in_beat[SIDE_W+:NP*SLOT_W];
  wire [`MQR_TAG_W-1:0] in_tag = in_side[SIDE_TAG_LSB+:`MQR_TAG_W];
  wire in_eos = in_side[SIDE_EOS_LSB];
  wire in_stale = !cfg_input_en || (`MQR_TAG_EPOCH(in_tag) != cfg_epoch);

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= 1'b0;
    end else begin
      epoch_reg <= cfg_epoch;
    end
  end

  // cell-id shift, cell_id mod 6 from base-4 digits of cell_id / 2
  reg [2:0] vshift_reg;
  wire [7:0] half_id = cfg_cell_id[8:1];
  wire [3:0] digit_sum = {2'b00, half_id[1:0]} + {2'b00, half_id[3:2]} + {2'b00, half_id[5:4]} + {2'b00, half_id[7:6]};
  reg [1:0] half_id_mod3;

  always @(*) begin
    case (digit_sum)
      4'd0, 4'd3, 4'd6, 4'd9, 4'd12: half_id_mod3 = 2'd0;
      4'd1, 4'd4, 4'd7, 4'd10: half_id_mod3 = 2'd1;
      default: half_id_mod3 = 2'd2;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      vshift_reg <= 3'd0;
    end else begin
      vshift_reg <= {half_id_mod3, cfg_cell_id[0]};
    end
  end

  // input decode
  wire [CTX_W-1:0] in_ctx = ctx_table[`MQR_TAG_CTX(in_tag)*CTX_W+:CTX_W];
  wire [`MQR_SYM_W-1:0] in_sym = `MQR_TAG_SYM(in_tag);
  wire in_cpext = `MQR_TAG_CPEXT(in_tag);
  wire [`MQR_PORTS_W-1:0] in_ports = `MQR_CTX_PORTS(in_ctx);
  wire in_four = (in_ports == `MQR_PORTS_4);
  wire in_one = !in_four && (in_ports != `MQR_PORTS_2);
  wire [3:0] in_slot_len = in_cpext ? 4'd6 : 4'd7;
  wire [3:0] in_l4 = in_cpext ? 4'd3 : 4'd4;
  wire in_slot = (in_sym >= in_slot_len);
  wire [3:0] in_l = in_slot ? (in_sym - in_slot_len) : in_sym;
  wire in_crs_sym = (in_l == 4'd0) || (in_l == in_l4) || (in_four && (in_l == 4'd1));
  wire in_txd4 = in_four && (`MQR_CTX_SCHEME(in_ctx) == `MQR_SCHEME_TXDIV);
  wire [2:0] in_rsel = !in_crs_sym ? 3'd0 : in_one ? {1'b0,
  `MQR_CTX_PB(in_ctx)
  } : {1'b1,
  `MQR_CTX_PB(in_ctx)
  };
  wire in_second_crs = (in_l >= in_l4);
  wire in_crs_slot_23 = (in_l >= 4'd1) && in_slot;

  reg [NP*3-1:0] in_k0;
  reg [3:0] v;
  reg [3:0] k0_sum;
  reg [NP-1:0] in_active;
  reg [6:0] in_nrb_m1;
  reg [CRS_W-1:0] in_m_last;
  reg [9:0] in_half;

  always @(*) begin
    for (p = 0; p < NP; p = p + 1) begin
      case (p)
        0: v = in_second_crs ? 4'd3 : 4'd0;
        1: v = in_second_crs ? 4'd0 : 4'd3;
        2: v = in_crs_slot_23 ? 4'd3 : 4'd0;
        default: v = in_crs_slot_23 ? 4'd0 : 4'd3;
      endcase
      k0_sum = v + {1'b0, vshift_reg};
      in_k0[p*3+:3] = (k0_sum >= 4'd6) ? k0_sum[2:0] - 3'd6 : k0_sum[2:0];
    end

    if (in_eos) begin
      in_active = 4'b0000;
    end else if (in_four) begin
      in_active = 4'b1111;
    end else if (in_one) begin
      in_active = 4'b0001;
    end else begin
      in_active = 4'b0011;
    end

    case (
    `MQR_CTX_BW(in_ctx)
    )
      `MQR_BW_1M4: begin
        in_nrb_m1 = 7'd5;
        in_m_last = 8'd10;
        in_half   = 10'd36;
      end
      `MQR_BW_3M: begin
        in_nrb_m1 = 7'd14;
        in_m_last = 8'd28;
        in_half   = 10'd90;
      end
      `MQR_BW_5M: begin
        in_nrb_m1 = 7'd24;
        in_m_last = 8'd48;
        in_half   = 10'd150;
      end
      `MQR_BW_10M: begin
        in_nrb_m1 = 7'd49;
        in_m_last = 8'd98;
        in_half   = 10'd300;
      end
      `MQR_BW_15M: begin
        in_nrb_m1 = 7'd74;
        in_m_last = 8'd148;
        in_half   = 10'd450;
      end
      default: begin
        in_nrb_m1 = 7'd99;
        in_m_last = 8'd198;
        in_half   = 10'd600;
      end
    endcase
  end

  // pipeline registers
  reg p0_valid_reg;
  reg p1_valid_reg;
  reg p2_valid_reg;
  reg f_valid_reg;
  reg s0_valid_reg;
  reg s1_valid_reg;
  reg s2_valid_reg;
  reg s3_valid_reg;
  reg s4_valid_reg;
  reg s5_valid_reg;

  reg [SIDE_W-1:0] p0_side_reg;
  reg [SIDE_W-1:0] p1_side_reg;
  reg [SIDE_W-1:0] p2_side_reg;
  reg [SIDE_W-1:0] f_side_reg;
  reg [SIDE_W-1:0] s0_side_reg;
  reg [SIDE_W-1:0] s1_side_reg;
  reg [SIDE_W-1:0] s2_side_reg;
  reg [SIDE_W-1:0] s3_side_reg;
  reg [SIDE_W-1:0] s4_side_reg;
  reg [SIDE_W-1:0] s5_side_reg;

  reg [NP*SLOT_W-1:0] p0_slot_reg;
  reg [NP*SLOT_W-1:0] p1_slot_reg;
  reg [NP*SLOT_W-1:0] p2_slot_reg;
  reg [NP*SLOT_W-1:0] f_slot_reg;
  reg [NP-1:0] p0_active_reg;
  reg [NP-1:0] p1_active_reg;
  reg [NP-1:0] p2_active_reg;
  reg [NP-1:0] f_active_reg;
  reg [NP-1:0] s0_active_reg;
  reg [NP-1:0] s1_active_reg;
  reg [NP-1:0] s2_active_reg;
  reg [NP-1:0] s3_active_reg;
  reg [6:0] p0_alpha_sel_reg;
  reg [6:0] p1_alpha_sel_reg;
  reg [6:0] p2_alpha_sel_reg;
  reg [NP*3-1:0] p0_k0_reg;
  reg [NP*3-1:0] p1_k0_reg;
  reg [6:0] p0_nrb_m1_reg;
  reg [6:0] p1_nrb_m1_reg;
  reg [CRS_W-1:0] p0_m_last_reg;
  reg [CRS_W-1:0] p1_m_last_reg;
  reg [9:0] p0_half_reg;
  reg [9:0] p1_half_reg;
  reg [8:0] p1_q_reg;
  reg [NP*CRS_W-1:0] p2_m_reg;
  reg [NP*5-1:0] p2_t_reg;
  reg [NP-1:0] p2_d7_reg;
  reg [NP*CRS_W-1:0] f_m_reg;
  reg [NP*18-1:0] f_w1_reg;
  reg [15:0] f_alpha_reg;
  reg [NP*PART_W-1:0] s0_p0_hi_reg;
  reg [NP*PART_W-1:0] s0_p0_lo_reg;
  reg [NP*PART_W-1:0] s0_p1_hi_reg;
  reg [NP*PART_W-1:0] s0_p1_lo_reg;
  reg [NP*WEIGHT_W-1:0] s1_a0_reg;
  reg [NP*WEIGHT_W-1:0] s1_a1_reg;
  reg [NP*(WEIGHT_W+18)-1:0] s2_q0_reg;
  reg [NP*(WEIGHT_W+18)-1:0] s2_q1_reg;
  reg [NP*2-1:0] s2_gain_reg;
  reg [NP*2-1:0] s3_gain_reg;
  reg [NOISE_W-1:0] s4_noise_reg;
  reg [NOISE_W-1:0] s5_noise_reg;

  // credits for the output fifo
  reg [LEVEL_W-1:0] inflight_reg;
  wire [LEVEL_W-1:0] fifo_level;
  wire [LEVEL_W:0] committed = {1'b0, fifo_level} + {1'b0, inflight_reg};
  wire credit_ok = (committed < FIFO_DEPTH[LEVEL_W:0]);

  // read stage
  wire f_move;
  wire f_ready = !f_valid_reg || f_move;
  wire p2_ready = !p2_valid_reg || f_ready;
  wire p1_ready = !p1_valid_reg || p2_ready;
  wire p0_ready = !p0_valid_reg || p1_ready;
  wire in_keep_ok = p0_ready && credit_ok;

  assign in_ready = !flush && (in_stale || in_keep_ok);

  wire in_keep = in_valid && in_ready && !in_stale;
  wire [NP*NA*RE_W-1:0] bracket_lower;
  wire [NP*NA*RE_W-1:0] bracket_upper;
  wire [NP*NA*EXP_W-1:0] bracket_exp;
  wire [NOISE_W-1:0] bracket_noise;

  mqr_ip_fetch #(
      .NUM_ANTENNAS(NA)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .f_valid     (f_valid_reg),
      .f_active    (f_active_reg),
      .f_m         (f_m_reg),
      .f_slot      (f_slot_reg),
      .f_closes    (f_side_reg[SIDE_LAST_LSB] || f_side_reg[SIDE_EOS_LSB]),
      .f_move      (f_move),
      .est_rd_en   (est_rd_en),
      .est_rd_addr (est_rd_addr),
      .est_rd_data (est_rd_data),
      .est_rd_exp  (est_rd_exp),
      .est_rd_noise(est_rd_noise),
      .lower       (bracket_lower),
      .upper       (bracket_upper),
      .est_exp     (bracket_exp),
      .noise       (bracket_noise)
  );

  // bracket location per port
  wire [ 8:0] p0_q;
  wire [22:0] sc_times = {12'd0, p0_side_reg[SIDE_SC_LSB+:`MQR_SC_W]} * 23'd2731;
  assign p0_q = sc_times[22:14];

  wire [NP*CRS_W-1:0] locate_m;
  wire [NP*5-1:0] locate_t;
  wire [NP-1:0] locate_d7;

  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_locate
      mqr_ip_locate u_locate (
          .sc    (p1_side_reg[SIDE_SC_LSB+:`MQR_SC_W]),
          .q     (p1_q_reg),
          .k0    (p1_k0_reg[gp*3+:3]),
          .nrb_m1(p1_nrb_m1_reg),
          .m_last(p1_m_last_reg),
          .half  (p1_half_reg),
          .m     (locate_m[gp*CRS_W+:CRS_W]),
          .t     (locate_t[gp*5+:5]),
          .d7    (locate_d7[gp])
      );
    end
  endgenerate

  // weights and amplitude ratio
  wire [NP*18-1:0] rom_w1;
  wire [15:0] rom_alpha;

  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_weight
      mqr_ip_weight_rom u_weight_rom (
          .d7(p2_d7_reg[gp]),
          .t (p2_t_reg[gp*5+:5]),
          .w1(rom_w1[gp*18+:18])
      );
    end
  endgenerate

  mqr_ip_power_rom u_power_rom (
      .pa   (p2_alpha_sel_reg[6:4]),
      .txd4 (p2_alpha_sel_reg[3]),
      .rsel (p2_alpha_sel_reg[2:0]),
      .alpha(rom_alpha)
  );

  // the weights take two cycles: the partial products of alpha * w in stage
  // s0, then their sum with the rounding, (alpha * w + 8192) >>> 14, and the
  // port mask in stage s1; alpha * w = (alpha * w[18:10]) * 1024 + alpha * w[9:0]
  reg [NP*PART_W-1:0] f_p0_hi;
  reg [NP*PART_W-1:0] f_p0_lo;
  reg [NP*PART_W-1:0] f_p1_hi;
  reg [NP*PART_W-1:0] f_p1_lo;
  reg [NP*WEIGHT_W-1:0] s0_a0;
  reg [NP*WEIGHT_W-1:0] s0_a1;
  reg signed [18:0] w0;
  reg signed [18:0] w1;
  reg signed [PART_W-1:0] part_hi0;
  reg signed [PART_W-1:0] part_hi1;
  reg signed [PART_W-1:0] part_lo0;
  reg signed [PART_W-1:0] part_lo1;
  reg signed [35:0] alpha_w0;
  reg signed [35:0] alpha_w1;

  always @(*) begin
    for (p = 0; p < NP; p = p + 1) begin
      w1 = {f_w1_reg[p*18+17], f_w1_reg[p*18+:18]};
      w0 = 19'sd65536 - w1;
      part_hi0 = $signed({1'b0, f_alpha_reg}) * $signed(w0[18:10]);
      part_hi1 = $signed({1'b0, f_alpha_reg}) * $signed(w1[18:10]);
      part_lo0 = $signed({1'b0, f_alpha_reg}) * $signed({1'b0, w0[9:0]});
      part_lo1 = $signed({1'b0, f_alpha_reg}) * $signed({1'b0, w1[9:0]});
      f_p0_hi[p*PART_W+:PART_W] = part_hi0;
      f_p1_hi[p*PART_W+:PART_W] = part_hi1;
      f_p0_lo[p*PART_W+:PART_W] = part_lo0;
      f_p1_lo[p*PART_W+:PART_W] = part_lo1;
    end
  end

  always @(*) begin
    for (p = 0; p < NP; p = p + 1) begin
      // the high part is signed, the low part unsigned
      alpha_w0 = $signed({s0_p0_hi_reg[p*PART_W+:PART_W], 10'd0}) +
          $signed({10'd0, s0_p0_lo_reg[p*PART_W+:PART_W]}) + 36'sd8192;
      alpha_w1 = $signed({s0_p1_hi_reg[p*PART_W+:PART_W], 10'd0}) +
          $signed({10'd0, s0_p1_lo_reg[p*PART_W+:PART_W]}) + 36'sd8192;
      if (s0_active_reg[p]) begin
        s0_a0[p*WEIGHT_W+:WEIGHT_W] = alpha_w0[14+:WEIGHT_W];
        s0_a1[p*WEIGHT_W+:WEIGHT_W] = alpha_w1[14+:WEIGHT_W];
      end else begin
        s0_a0[p*WEIGHT_W+:WEIGHT_W] = {WEIGHT_W{1'b0}};
        s0_a1[p*WEIGHT_W+:WEIGHT_W] = {WEIGHT_W{1'b0}};
      end
    end
  end

  // gain class of each port's weights, from |a0| + |a1| before the scaling
  // by 1 / root two: 0 up to 2^16, 1 up to 2^17, 2 up to 2^18, else 3 (see
  // mqr_ip_align); then the weights are scaled by 1 / root two, because the
  // estimates are root two times the channel, and kept with 18 fraction bits:
  // product in stage s2, (a * 92682 + 2^14) >>> 15 in stage s3
  localparam signed [17:0] INV_SQRT2 = 18'sd92682;
  localparam integer Q_W = WEIGHT_W + 18;
  reg [NP*2-1:0] s1_gain;
  reg [WEIGHT_W-1:0] abs_a0;
  reg [WEIGHT_W-1:0] abs_a1;
  reg [WEIGHT_W:0] abs_sum;
  reg [NP*Q_W-1:0] s1_q0;
  reg [NP*Q_W-1:0] s1_q1;
  reg [NP*SCALED_W-1:0] s2_a0;
  reg [NP*SCALED_W-1:0] s2_a1;
  reg signed [Q_W-1:0] q_round0;
  reg signed [Q_W-1:0] q_round1;
  integer gp_gain;

  always @(*) begin
    for (gp_gain = 0; gp_gain < NP; gp_gain = gp_gain + 1) begin
      abs_a0 = s1_a0_reg[gp_gain*WEIGHT_W+WEIGHT_W-1] ? -s1_a0_reg[gp_gain*WEIGHT_W+:WEIGHT_W] :
          s1_a0_reg[gp_gain*WEIGHT_W+:WEIGHT_W];
      abs_a1 = s1_a1_reg[gp_gain*WEIGHT_W+WEIGHT_W-1] ? -s1_a1_reg[gp_gain*WEIGHT_W+:WEIGHT_W] :
          s1_a1_reg[gp_gain*WEIGHT_W+:WEIGHT_W];
      abs_sum = {1'b0, abs_a0} + {1'b0, abs_a1};
      if (abs_sum <= 21'd65536) begin
        s1_gain[gp_gain*2+:2] = 2'd0;
      end else if (abs_sum <= 21'd131072) begin
        s1_gain[gp_gain*2+:2] = 2'd1;
      end else if (abs_sum <= 21'd262144) begin
        s1_gain[gp_gain*2+:2] = 2'd2;
      end else begin
        s1_gain[gp_gain*2+:2] = 2'd3;
      end
      s1_q0[gp_gain*Q_W+:Q_W] = $signed(s1_a0_reg[gp_gain*WEIGHT_W+:WEIGHT_W]) * INV_SQRT2;
      s1_q1[gp_gain*Q_W+:Q_W] = $signed(s1_a1_reg[gp_gain*WEIGHT_W+:WEIGHT_W]) * INV_SQRT2;
      q_round0 = $signed(s2_q0_reg[gp_gain*Q_W+:Q_W]) + $signed({{(Q_W - 15) {1'b0}}, 1'b1, 14'd0});
      q_round1 = $signed(s2_q1_reg[gp_gain*Q_W+:Q_W]) + $signed({{(Q_W - 15) {1'b0}}, 1'b1, 14'd0});
      s2_a0[gp_gain*SCALED_W+:SCALED_W] = q_round0[15+:SCALED_W];
      s2_a1[gp_gain*SCALED_W+:SCALED_W] = q_round1[15+:SCALED_W];
    end
  end

  // pipeline valid bits
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      p0_valid_reg <= 1'b0;
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      f_valid_reg  <= 1'b0;
      s0_valid_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s5_valid_reg <= 1'b0;
    end else begin
      if (p0_ready) begin
        p0_valid_reg <= in_keep;
      end
      if (p1_ready) begin
        p1_valid_reg <= p0_valid_reg;
      end
      if (p2_ready) begin
        p2_valid_reg <= p1_valid_reg;
      end
      if (f_ready) begin
        f_valid_reg <= p2_valid_reg;
      end
      s0_valid_reg <= f_move;
      s1_valid_reg <= s0_valid_reg;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      inflight_reg <= {LEVEL_W{1'b0}};
    end else begin
      inflight_reg <= inflight_reg + {{(LEVEL_W - 1) {1'b0}}, in_keep} - {{(LEVEL_W - 1) {1'b0}}, s5_valid_reg};
    end
  end

  // pipeline data
  always @(posedge clk) begin
    if (p0_ready) begin
      p0_side_reg <= in_side;
      p0_slot_reg <= in_est_slot;
      p0_active_reg <= in_active;
      p0_alpha_sel_reg <= {`MQR_CTX_PA(in_ctx), in_txd4, in_rsel};
      p0_k0_reg <= in_k0;
      p0_nrb_m1_reg <= in_nrb_m1;
      p0_m_last_reg <= in_m_last;
      p0_half_reg <= in_half;
    end
    if (p1_ready) begin
      p1_side_reg <= p0_side_reg;
      p1_slot_reg <= p0_slot_reg;
      p1_active_reg <= p0_active_reg;
      p1_alpha_sel_reg <= p0_alpha_sel_reg;
      p1_k0_reg <= p0_k0_reg;
      p1_nrb_m1_reg <= p0_nrb_m1_reg;
      p1_m_last_reg <= p0_m_last_reg;
      p1_half_reg <= p0_half_reg;
      p1_q_reg <= p0_q;
    end
    if (p2_ready) begin
      p2_side_reg <= p1_side_reg;
      p2_slot_reg <= p1_slot_reg;
      p2_active_reg <= p1_active_reg;
      p2_alpha_sel_reg <= p1_alpha_sel_reg;
      p2_m_reg <= locate_m;
      p2_t_reg <= locate_t;
      p2_d7_reg <= locate_d7;
    end
    if (f_ready) begin
      f_side_reg <= p2_side_reg;
      f_slot_reg <= p2_slot_reg;
      f_active_reg <= p2_active_reg;
      f_m_reg <= p2_m_reg;
      f_w1_reg <= rom_w1;
      f_alpha_reg <= rom_alpha;
    end
    s0_side_reg <= f_side_reg;
    s0_active_reg <= f_active_reg;
    s0_p0_hi_reg <= f_p0_hi;
    s0_p0_lo_reg <= f_p0_lo;
    s0_p1_hi_reg <= f_p1_hi;
    s0_p1_lo_reg <= f_p1_lo;
    s1_side_reg <= s0_side_reg;
    s1_active_reg <= s0_active_reg;
    s1_a0_reg <= s0_a0;
    s1_a1_reg <= s0_a1;
    // the bracket estimates of a beat are in place EST_RD_LATENCY + 1 = 4
    // cycles after its last read, so the weights wait two more stages
    s2_side_reg <= s1_side_reg;
    s2_active_reg <= s1_active_reg;
    s2_q0_reg <= s1_q0;
    s2_q1_reg <= s1_q1;
    s2_gain_reg <= s1_gain;
    s3_side_reg <= s2_side_reg;
    s3_active_reg <= s2_active_reg;
    s3_gain_reg <= s2_gain_reg;
    s4_side_reg <= s3_side_reg;
    s4_noise_reg <= bracket_noise;
    s5_side_reg <= s4_side_reg;
    s5_noise_reg <= s4_noise_reg;
  end

  // channel values
  localparam integer SUM_W = `MQR_BIN_W + SCALED_W + 1;
  wire [NA*NP*2*SUM_W-1:0] s5_v;
  wire [NA*NP*5-1:0] s3_lead;
  wire [NA*NP*RE_W-1:0] s5_h_aligned;
  wire [  NA*EXP_W-1:0] s5_h_exp;

  generate
    for (ga = 0; ga < NA; ga = ga + 1) begin : g_antenna
      wire [NP*EXP_W-1:0] port_exp;
      for (gp = 0; gp < NP; gp = gp + 1) begin : g_port
        assign port_exp[gp*EXP_W+:EXP_W] = bracket_exp[(gp*NA+ga)*EXP_W+:EXP_W];
        mqr_ip_mac #(
            .WEIGHT_W(SCALED_W)
        ) u_mac (
            .clk (clk),
            .a0  (s2_a0[gp*SCALED_W+:SCALED_W]),
            .a1  (s2_a1[gp*SCALED_W+:SCALED_W]),
            .h0  (bracket_lower[(gp*NA+ga)*RE_W+:RE_W]),
            .h1  (bracket_upper[(gp*NA+ga)*RE_W+:RE_W]),
            .v   (s5_v[(ga*NP+gp)*2*SUM_W+:2*SUM_W]),
            .lead(s3_lead[(ga*NP+gp)*5+:5])
        );
      end

      mqr_ip_align #(
          .SUM_W (SUM_W),
          .FRAC_W(18)
      ) u_align (
          .clk    (clk),
          .active (s3_active_reg),
          .exp_in (port_exp),
          .lead_in(s3_lead[ga*NP*5+:NP*5]),
          .gain_in(s3_gain_reg),
          .v_in   (s5_v[ga*NP*2*SUM_W+:NP*2*SUM_W]),
          .h_out  (s5_h_aligned[ga*NP*RE_W+:NP*RE_W]),
          .exp_out(s5_h_exp[ga*EXP_W+:EXP_W])
      );
    end
  endgenerate

  // output fifo
  wire [OUT_W-1:0] fifo_in = {s5_noise_reg, s5_h_exp, s5_h_aligned, s5_side_reg};
  wire [OUT_W-1:0] fifo_out;
  wire fifo_in_ready;

  mqr_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(OUT_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(s5_valid_reg),
      .s_ready(fifo_in_ready),
      .s_data (fifo_in),
      .m_valid(m_ch_valid),
      .m_ready(m_ch_ready),
      .m_data (fifo_out),
      .level  (fifo_level)
  );

  assign m_ch_y = fifo_out[SIDE_Y_LSB+:NA*RE_W];
  assign m_ch_y_exp = fifo_out[SIDE_YEXP_LSB+:NA*EXP_W];
  assign m_ch_sc = fifo_out[SIDE_SC_LSB+:`MQR_SC_W];
  assign m_ch_tag = fifo_out[SIDE_TAG_LSB+:`MQR_TAG_W];
  assign m_ch_last = fifo_out[SIDE_LAST_LSB];
  assign m_ch_eos = fifo_out[SIDE_EOS_LSB];
  assign m_ch_left = fifo_out[SIDE_LEFT_LSB+:`MQR_RE_LEFT_W];
  assign m_ch_h = fifo_out[SIDE_W+:NA*NP*RE_W];
  assign m_ch_h_exp = fifo_out[SIDE_W+NA*NP*RE_W+:NA*EXP_W];
  assign m_ch_noise = fifo_out[SIDE_W+NA*NP*RE_W+NA*EXP_W+:NOISE_W];

  assign ip_busy = in_valid || (inflight_reg != {LEVEL_W{1'b0}}) || m_ch_valid;

endmodule
