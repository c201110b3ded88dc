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
    input wire [NUM_ANTENNAS*`MQR_EST_RE_W-1:0] est_rd_data,
    input wire [NUM_ANTENNAS*`MQR_EXP_W-1:0] est_rd_exp,
    input wire [`MQR_NOISE_W-1:0] est_rd_noise,
    output wire est_release,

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
  localparam integer NUM_TAPS = 2;
  localparam integer NB = NP * NUM_TAPS;
  localparam integer NUM_GROUPS = 2;
  localparam integer RE_W = `MQR_RE_W;
  localparam integer EST_RE_W = `MQR_EST_RE_W;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer CRS_W = `MQR_CRS_IDX_W;
  localparam integer SLOT_W = `MQR_EST_SLOT_W;
  localparam integer NOISE_W = `MQR_NOISE_W;
  localparam integer CTX_W = `MQR_CTX_FIELD_W;
  localparam integer FIFO_DEPTH = 6;
  localparam integer LEVEL_W = $clog2(FIFO_DEPTH + 1);
  // weights and amplitudes carry FRAC_W fraction bits
  localparam integer FRAC_W = 24;
  localparam integer B_W = 27;
  localparam integer GAMMA_W = 25;
  localparam integer GAMMA_T_W = 27;
  localparam integer W_W = 26;
  localparam integer WEIGHT_W = 28;
  // amplitude copies: one per port of the group and per weight
  localparam integer GAMMA_COPIES = 4;
  // operand copies of the piece products, one per pair of pieces
  localparam integer OPERAND_COPIES = 2;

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

  // epoch and drain
  reg  epoch_reg;
  wire flush = (epoch_reg != cfg_epoch);

  // input skid, so that s_re_ready depends on a register and rst_n only; the
  // estimate slots are derived from the tag
  localparam integer IN_W = SIDE_W;

  wire skid_ready;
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
      .s_ready(skid_ready),
      .s_data({s_re_left, s_re_eos, s_re_last, s_re_tag, s_re_sc, s_re_exp, s_re_data}),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data(in_beat)
  );

  assign s_re_ready = rst_n && skid_ready;

  wire [SIDE_W-1:0] in_side = in_beat;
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

  // cell-id shift, cell_id mod 6 from base-4 digits of cell_id / 2, and
  // the shift three subcarriers on
  reg [2:0] vshift_reg;
  reg [2:0] vshift3_reg;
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

  wire [2:0] vshift = {half_id_mod3, cfg_cell_id[0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      vshift_reg  <= 3'd0;
      vshift3_reg <= 3'd3;
    end else begin
      vshift_reg  <= vshift;
      vshift3_reg <= (vshift >= 3'd3) ? vshift - 3'd3 : vshift + 3'd3;
    end
  end

  // input decode
  wire [CTX_W-1:0] in_ctx = ctx_table[`MQR_TAG_CTX(in_tag)*CTX_W+:CTX_W];
  wire [`MQR_SYM_W-1:0] in_sym = `MQR_TAG_SYM(in_tag);
  wire [`MQR_SYM_W-1:0] in_nsym = `MQR_CTX_NSYM(in_ctx);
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

  // ordinal of the last crs symbol of each group below nsym
  wire [1:0] in_last0 = in_cpext ?
      {1'b0, in_nsym > 4'd3} + {1'b0, in_nsym > 4'd6} + {1'b0, in_nsym > 4'd9} :
      {1'b0, in_nsym > 4'd4} + {1'b0, in_nsym > 4'd7} + {1'b0, in_nsym > 4'd11};
  wire [1:0] in_last1 = {1'b0, in_nsym > (in_cpext ? 4'd7 : 4'd8)};

  reg [NP-1:0] in_active;
  reg [6:0] in_nrb_m1;
  reg [CRS_W-1:0] in_m_last;
  reg [9:0] in_half;

  always @(*) begin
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
  reg p3_valid_reg;
  reg f_valid_reg;

  reg [SIDE_W-1:0] p0_side_reg;
  reg [SIDE_W-1:0] p1_side_reg;
  reg [SIDE_W-1:0] p2_side_reg;
  reg [SIDE_W-1:0] p3_side_reg;
  reg [SIDE_W-1:0] f_side_reg;

  // stages after the read stage, s0 to s11; the estimates of a beat are in
  // its bracket registers in stage s3, EST_RD_LATENCY + 1 = 4 cycles after its
  // last read
  localparam integer POST = 12;
  localparam integer EST_STAGE = 3;
  localparam integer NOISE_STAGES = POST - EST_STAGE - 1;

  reg [POST-1:0] post_valid_reg;
  reg [POST*SIDE_W-1:0] post_side_reg;
  reg [(EST_STAGE+1)*NP-1:0] post_active_reg;
  reg [(EST_STAGE+1)*NUM_GROUPS-1:0] post_two_reg;
  reg [NOISE_STAGES*NOISE_W-1:0] post_noise_reg;

  wire [NP-1:0] s3_active = post_active_reg[EST_STAGE*NP+:NP];
  wire [NUM_GROUPS-1:0] s3_two = post_two_reg[EST_STAGE*NUM_GROUPS+:NUM_GROUPS];
  wire out_valid = post_valid_reg[POST-1];
  wire [SIDE_W-1:0] out_side = post_side_reg[(POST-1)*SIDE_W+:SIDE_W];
  wire [NOISE_W-1:0] out_noise = post_noise_reg[(NOISE_STAGES-1)*NOISE_W+:NOISE_W];

  reg [NP-1:0] p0_active_reg;
  reg [NP-1:0] p1_active_reg;
  reg [NP-1:0] p2_active_reg;
  reg [NP-1:0] p3_active_reg;
  reg [NP-1:0] f_active_reg;
  reg [NUM_GROUPS-1:0] p1_two_reg;
  reg [NUM_GROUPS-1:0] p2_two_reg;
  reg [NUM_GROUPS-1:0] p3_two_reg;
  reg [NUM_GROUPS-1:0] f_two_reg;
  reg [6:0] p0_amplitude_sel_reg;
  reg [NUM_GROUPS*2-1:0] p0_last_reg;
  reg [6:0] p0_nrb_m1_reg;
  reg [6:0] p1_nrb_m1_reg;
  reg [CRS_W-1:0] p0_m_last_reg;
  reg [CRS_W-1:0] p1_m_last_reg;
  reg [9:0] p0_half_reg;
  reg [9:0] p1_half_reg;
  reg [8:0] p1_q_reg;
  reg [OPERAND_COPIES*NUM_GROUPS*NUM_TAPS*GAMMA_W-1:0] p1_gamma_reg;
  reg [OPERAND_COPIES*NUM_GROUPS*B_W-1:0] p1_b0_reg;
  reg [OPERAND_COPIES*NUM_GROUPS*B_W-1:0] p1_b1_reg;
  reg [NB-1:0] p1_used_reg;
  reg [NB-1:0] p2_used_reg;
  reg [NB-1:0] p3_used_reg;
  reg [NB-1:0] f_used_reg;
  reg [NB*SLOT_W-1:0] p1_slot_reg;
  reg [NB*SLOT_W-1:0] p2_slot_reg;
  reg [NB*SLOT_W-1:0] p3_slot_reg;
  reg [NB*SLOT_W-1:0] f_slot_reg;
  reg [NB*3-1:0] p1_k0_reg;
  reg [NB*CRS_W-1:0] p2_m_reg;
  reg [NB*5-1:0] p2_t_reg;
  reg [NB-1:0] p2_d7_reg;
  reg [NB*CRS_W-1:0] p3_m_reg;
  reg [NB*5-1:0] p3_t_reg;
  reg [NB-1:0] p3_d7_reg;
  reg [NB*CRS_W-1:0] f_m_reg;
  reg [OPERAND_COPIES*NB*W_W-1:0] f_w0_reg;
  reg [OPERAND_COPIES*NB*W_W-1:0] f_w1_reg;

  // credits for the output fifo, held from the read stage on
  reg [LEVEL_W-1:0] inflight_reg;
  wire [LEVEL_W-1:0] fifo_level;
  wire [LEVEL_W:0] committed = {1'b0, fifo_level} + {1'b0, inflight_reg};
  wire credit_ok = (committed < FIFO_DEPTH[LEVEL_W:0]);

  // read stage
  wire f_move;
  wire f_reads_done;
  wire f_ready = !f_valid_reg || f_move;
  wire p3_ready = !p3_valid_reg || f_ready;
  wire p2_ready = !p2_valid_reg || p3_ready;
  wire p1_ready = !p1_valid_reg || p2_ready;
  wire p0_ready = !p0_valid_reg || p1_ready;

  assign in_ready = !flush && (in_stale || p0_ready);

  wire in_keep = in_valid && in_ready && !in_stale;
  wire [NB*NA*EST_RE_W-1:0] bracket_lower;
  wire [NB*NA*EST_RE_W-1:0] bracket_upper;
  wire [NB*NA*EXP_W-1:0] bracket_exp;
  wire [NOISE_W-1:0] bracket_noise;

  mqr_ip_fetch #(
      .NUM_ANTENNAS(NA),
      .NUM_TAPS    (NUM_TAPS)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .f_valid     (f_valid_reg),
      .f_used      (f_used_reg),
      .f_m         (f_m_reg),
      .f_slot      (f_slot_reg),
      .f_closes    (f_side_reg[SIDE_LAST_LSB] || f_side_reg[SIDE_EOS_LSB]),
      .f_credit    (credit_ok),
      .f_move      (f_move),
      .f_reads_done(f_reads_done),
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

  // time taps of each group, and per port and tap the use, estimate slot
  // and first crs offset
  wire [`MQR_TAG_W-1:0] p0_tag = p0_side_reg[SIDE_TAG_LSB+:`MQR_TAG_W];
  wire [NUM_GROUPS-1:0] tap_two;
  wire [NUM_GROUPS*B_W-1:0] tap_b0;
  wire [NUM_GROUPS*B_W-1:0] tap_b1;
  wire [NB-1:0] tap_used;
  wire [NB*SLOT_W-1:0] tap_slot;
  wire [NB*3-1:0] tap_k0;

  mqr_ip_taps #(
      .B_W(B_W)
  ) u_taps (
      .cp_ext      (`MQR_TAG_CPEXT(p0_tag)),
      .sym         (`MQR_TAG_SYM(p0_tag)),
      .ctx_low     (p0_tag[`MQR_TAG_CTX_LSB]),
      .last_ordinal(p0_last_reg),
      .active      (p0_active_reg),
      .vshift      (vshift_reg),
      .vshift3     (vshift3_reg),
      .two_taps    (tap_two),
      .b0          (tap_b0),
      .b1          (tap_b1),
      .used        (tap_used),
      .slot        (tap_slot),
      .k0          (tap_k0)
  );

  // bracket location per port and tap
  wire [ 8:0] p0_q;
  wire [22:0] sc_times = {12'd0, p0_side_reg[SIDE_SC_LSB+:`MQR_SC_W]} * 23'd2731;
  assign p0_q = sc_times[22:14];

  wire [NB*CRS_W-1:0] locate_m;
  wire [NB*5-1:0] locate_t;
  wire [NB-1:0] locate_d7;

  generate
    for (gp = 0; gp < NB; gp = gp + 1) begin : g_locate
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

  // frequency weights and amplitude ratio
  wire [ NB*W_W-1:0] rom_w0;
  wire [ NB*W_W-1:0] rom_w1;
  wire [GAMMA_W-1:0] rom_gamma;

  generate
    for (gp = 0; gp < NB; gp = gp + 1) begin : g_weight
      mqr_ip_weight_rom u_weight_rom (
          .d7(p3_d7_reg[gp]),
          .t (p3_t_reg[gp*5+:5]),
          .w0(rom_w0[gp*W_W+:W_W]),
          .w1(rom_w1[gp*W_W+:W_W])
      );
    end
  endgenerate

  mqr_ip_power_rom u_power_rom (
      .pa   (p0_amplitude_sel_reg[6:4]),
      .txd4 (p0_amplitude_sel_reg[3]),
      .rsel (p0_amplitude_sel_reg[2:0]),
      .gamma(rom_gamma)
  );

  // release of a symbol's estimates, once the last read of its last re is
  // issued; that re may still wait in the read stage for a credit
  reg  est_release_reg;
  reg  release_sent_reg;
  wire release_now = f_reads_done && f_side_reg[SIDE_LAST_LSB] && !release_sent_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      est_release_reg  <= 1'b0;
      release_sent_reg <= 1'b0;
    end else begin
      est_release_reg <= release_now;
      if (f_move) begin
        release_sent_reg <= 1'b0;
      end else if (release_now) begin
        release_sent_reg <= 1'b1;
      end
    end
  end

  assign est_release = est_release_reg;

  // the amplitude and the tap weights are registered once for each product
  // and pair of pieces, so that an operand bit drives one piece multiplier.
  // the flat synthesis of the large build missed by 30 ps behind a weight
  // bit that drove two pieces. keep stops synthesis from joining the copies
  (* keep *)
  always @(posedge clk) begin
    if (p1_ready) begin
      p1_gamma_reg <= {(OPERAND_COPIES * NUM_GROUPS * NUM_TAPS) {rom_gamma}};
      p1_b0_reg <= {OPERAND_COPIES{tap_b0}};
      p1_b1_reg <= {OPERAND_COPIES{tap_b1}};
    end
  end

  // tap amplitudes gamma_1 = (gamma * b1 + 2^23) >>> 24 and gamma_0 =
  // gamma - gamma_1, the latter taken as (gamma * b0 + 2^23 - 1) >>> 24, over
  // stages p2, p3 and f
  wire [  GAMMA_COPIES*NUM_GROUPS*GAMMA_T_W-1:0] f_gamma0;
  wire [  GAMMA_COPIES*NUM_GROUPS*GAMMA_T_W-1:0] f_gamma1;
  wire [OPERAND_COPIES*NUM_GROUPS*GAMMA_T_W-1:0] p1_gamma_x0;
  wire [OPERAND_COPIES*NUM_GROUPS*GAMMA_T_W-1:0] p1_gamma_x1;

  generate
    for (gp = 0; gp < OPERAND_COPIES * NUM_GROUPS; gp = gp + 1) begin : g_gamma_in
      assign p1_gamma_x0[gp*GAMMA_T_W+:GAMMA_T_W] = {
        {(GAMMA_T_W - GAMMA_W) {1'b0}}, p1_gamma_reg[(gp*NUM_TAPS)*GAMMA_W+:GAMMA_W]
      };
      assign p1_gamma_x1[gp*GAMMA_T_W+:GAMMA_T_W] = {
        {(GAMMA_T_W - GAMMA_W) {1'b0}}, p1_gamma_reg[(gp*NUM_TAPS+1)*GAMMA_W+:GAMMA_W]
      };
    end
  endgenerate

  mqr_ip_weights #(
      .COUNT (NUM_GROUPS),
      .X_W   (GAMMA_T_W),
      .Y_W   (B_W),
      .OUT_W (GAMMA_T_W),
      .COPIES(GAMMA_COPIES),
      .X_COPIES(OPERAND_COPIES),
      .Y_COPIES(OPERAND_COPIES),
      .FRAC_W(FRAC_W)
  ) u_amplitudes (
      .clk   (clk),
      .enable({f_ready, p3_ready, p2_ready}),
      .used  ({NUM_GROUPS{1'b1}}),
      .x0    (p1_gamma_x0),
      .x1    (p1_gamma_x1),
      .y0    (p1_b0_reg),
      .y1    (p1_b1_reg),
      .a0    (f_gamma0),
      .a1    (f_gamma1)
  );

  // each bracket takes the amplitude of its group and tap, one copy for each
  // of its two weights
  wire [NB*GAMMA_T_W-1:0] f_bracket_gamma0;
  wire [NB*GAMMA_T_W-1:0] f_bracket_gamma1;

  generate
    for (gp = 0; gp < NB; gp = gp + 1) begin : g_gamma
      localparam integer GROUP = gp / (2 * NUM_TAPS);
      localparam integer TAP = gp % NUM_TAPS;
      localparam integer COPY0 = ((gp / NUM_TAPS) % 2) * 2;
      localparam integer COPY1 = COPY0 + 1;
      localparam integer BASE0 = (COPY0 * NUM_GROUPS + GROUP) * GAMMA_T_W;
      localparam integer BASE1 = (COPY1 * NUM_GROUPS + GROUP) * GAMMA_T_W;
      if (TAP == 0) begin : g_earlier
        assign f_bracket_gamma0[gp*GAMMA_T_W+:GAMMA_T_W] = f_gamma0[BASE0+:GAMMA_T_W];
        assign f_bracket_gamma1[gp*GAMMA_T_W+:GAMMA_T_W] = f_gamma0[BASE1+:GAMMA_T_W];
      end else begin : g_later
        assign f_bracket_gamma0[gp*GAMMA_T_W+:GAMMA_T_W] = f_gamma1[BASE0+:GAMMA_T_W];
        assign f_bracket_gamma1[gp*GAMMA_T_W+:GAMMA_T_W] = f_gamma1[BASE1+:GAMMA_T_W];
      end
    end
  endgenerate

  // the frequency weights likewise, once for each pair of pieces, because
  // their products came within 6 ps of the amplitude path in the synthesis
  // of the unit alone
  (* keep *)
  always @(posedge clk) begin
    if (f_ready) begin
      f_w0_reg <= {OPERAND_COPIES{rom_w0}};
      f_w1_reg <= {OPERAND_COPIES{rom_w1}};
    end
  end

  // frequency weights a_t1 = (gamma_t * w1 + 2^23) >>> 24 and a_t0 = gamma_t -
  // a_t1, the latter taken as (gamma_t * w0 + 2^23 - 1) >>> 24, over stages s0
  // to s2
  wire [NB*WEIGHT_W-1:0] weight_a0;
  wire [NB*WEIGHT_W-1:0] weight_a1;

  mqr_ip_weights #(
      .COUNT (NB),
      .X_W   (GAMMA_T_W),
      .Y_W   (W_W),
      .OUT_W (WEIGHT_W),
      .COPIES(1),
      .X_COPIES(1),
      .Y_COPIES(OPERAND_COPIES),
      .FRAC_W(FRAC_W)
  ) u_weights (
      .clk   (clk),
      .enable(3'b111),
      .used  (f_used_reg),
      .x0    (f_bracket_gamma0),
      .x1    (f_bracket_gamma1),
      .y0    (f_w0_reg),
      .y1    (f_w1_reg),
      .a0    (weight_a0),
      .a1    (weight_a1)
  );

  // pipeline valid bits
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      p0_valid_reg <= 1'b0;
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
      f_valid_reg <= 1'b0;
      post_valid_reg <= {POST{1'b0}};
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
      if (p3_ready) begin
        p3_valid_reg <= p2_valid_reg;
      end
      if (f_ready) begin
        f_valid_reg <= p3_valid_reg;
      end
      post_valid_reg <= {post_valid_reg[POST-2:0], f_move};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      inflight_reg <= {LEVEL_W{1'b0}};
    end else begin
      inflight_reg <= inflight_reg + {{(LEVEL_W - 1) {1'b0}}, f_move} - {{(LEVEL_W - 1) {1'b0}}, out_valid};
    end
  end

  // pipeline data
  always @(posedge clk) begin
    if (p0_ready) begin
      p0_side_reg <= in_side;
      p0_active_reg <= in_active;
      p0_amplitude_sel_reg <= {`MQR_CTX_PA(in_ctx), in_txd4, in_rsel};
      p0_last_reg <= {in_last1, in_last0};
      p0_nrb_m1_reg <= in_nrb_m1;
      p0_m_last_reg <= in_m_last;
      p0_half_reg <= in_half;
    end
    if (p1_ready) begin
      p1_side_reg <= p0_side_reg;
      p1_active_reg <= p0_active_reg;
      p1_two_reg <= tap_two;
      p1_used_reg <= tap_used;
      p1_slot_reg <= tap_slot;
      p1_k0_reg <= tap_k0;
      p1_nrb_m1_reg <= p0_nrb_m1_reg;
      p1_m_last_reg <= p0_m_last_reg;
      p1_half_reg <= p0_half_reg;
      p1_q_reg <= p0_q;
    end
    if (p2_ready) begin
      p2_side_reg <= p1_side_reg;
      p2_active_reg <= p1_active_reg;
      p2_two_reg <= p1_two_reg;
      p2_used_reg <= p1_used_reg;
      p2_slot_reg <= p1_slot_reg;
      p2_m_reg <= locate_m;
      p2_t_reg <= locate_t;
      p2_d7_reg <= locate_d7;
    end
    if (p3_ready) begin
      p3_side_reg <= p2_side_reg;
      p3_active_reg <= p2_active_reg;
      p3_two_reg <= p2_two_reg;
      p3_used_reg <= p2_used_reg;
      p3_slot_reg <= p2_slot_reg;
      p3_m_reg <= p2_m_reg;
      p3_t_reg <= p2_t_reg;
      p3_d7_reg <= p2_d7_reg;
    end
    if (f_ready) begin
      f_side_reg <= p3_side_reg;
      f_active_reg <= p3_active_reg;
      f_two_reg <= p3_two_reg;
      f_used_reg <= p3_used_reg;
      f_slot_reg <= p3_slot_reg;
      f_m_reg <= p3_m_reg;
    end
    post_side_reg <= {post_side_reg[(POST-1)*SIDE_W-1:0], f_side_reg};
    post_active_reg <= {post_active_reg[EST_STAGE*NP-1:0], f_active_reg};
    post_two_reg <= {post_two_reg[EST_STAGE*NUM_GROUPS-1:0], f_two_reg};
    post_noise_reg <= {post_noise_reg[(NOISE_STAGES-1)*NOISE_W-1:0], bracket_noise};
  end

  // channel values
  localparam integer SUM_W = `MQR_EST_W + WEIGHT_W + 2;
  wire [NA*NP*2*SUM_W-1:0] s8_v;
  wire [NA*NP*RE_W-1:0] s11_h;
  wire [NA*EXP_W-1:0] s11_h_exp;

  generate
    for (ga = 0; ga < NA; ga = ga + 1) begin : g_antenna
      wire [NP*EXP_W-1:0] port_exp;
      for (gp = 0; gp < NP; gp = gp + 1) begin : g_port
        localparam integer B0 = gp * NUM_TAPS;
        localparam integer B1 = gp * NUM_TAPS + 1;
        mqr_ip_port #(
            .WEIGHT_W(WEIGHT_W)
        ) u_port (
            .clk     (clk),
            .two_taps(s3_two[gp/2]),
            .tap0_a0 (weight_a0[B0*WEIGHT_W+:WEIGHT_W]),
            .tap0_a1 (weight_a1[B0*WEIGHT_W+:WEIGHT_W]),
            .tap1_a0 (weight_a0[B1*WEIGHT_W+:WEIGHT_W]),
            .tap1_a1 (weight_a1[B1*WEIGHT_W+:WEIGHT_W]),
            .tap0_h0 (bracket_lower[(B0*NA+ga)*EST_RE_W+:EST_RE_W]),
            .tap0_h1 (bracket_upper[(B0*NA+ga)*EST_RE_W+:EST_RE_W]),
            .tap1_h0 (bracket_lower[(B1*NA+ga)*EST_RE_W+:EST_RE_W]),
            .tap1_h1 (bracket_upper[(B1*NA+ga)*EST_RE_W+:EST_RE_W]),
            .tap0_exp(bracket_exp[(B0*NA+ga)*EXP_W+:EXP_W]),
            .tap1_exp(bracket_exp[(B1*NA+ga)*EXP_W+:EXP_W]),
            .port_exp(port_exp[gp*EXP_W+:EXP_W]),
            .v       (s8_v[(ga*NP+gp)*2*SUM_W+:2*SUM_W])
        );
      end

      mqr_ip_align #(
          .SUM_W (SUM_W),
          .FRAC_W(FRAC_W)
      ) u_align (
          .clk    (clk),
          .active (s3_active),
          .exp_in (port_exp),
          .v_in   (s8_v[ga*NP*2*SUM_W+:NP*2*SUM_W]),
          .h_out  (s11_h[ga*NP*RE_W+:NP*RE_W]),
          .exp_out(s11_h_exp[ga*EXP_W+:EXP_W])
      );
    end
  endgenerate

  // output fifo, cut into arrays of at most 4096 bits, the largest kept in
  // flops; the chunks move together, so chunk 0 gives the flags and level
  localparam integer ARRAY_BITS = 4096;
  localparam integer CHUNK_W = ARRAY_BITS / FIFO_DEPTH;
  localparam integer CHUNKS = (OUT_W + CHUNK_W - 1) / CHUNK_W;

  wire [CHUNKS*CHUNK_W-1:0] fifo_in = {
    {(CHUNKS * CHUNK_W - OUT_W) {1'b0}}, out_noise, s11_h_exp, s11_h, out_side
  };
  wire [CHUNKS*CHUNK_W-1:0] fifo_word;
  wire [OUT_W-1:0] fifo_out = fifo_word[OUT_W-1:0];
  wire [CHUNKS-1:0] chunk_in_ready;
  wire [CHUNKS-1:0] chunk_out_valid;
  wire [CHUNKS*LEVEL_W-1:0] chunk_level;
  wire fifo_in_ready = chunk_in_ready[0];

  genvar gc;

  generate
    for (gc = 0; gc < CHUNKS; gc = gc + 1) begin : g_chunk
      mqr_fifo #(
          .DEPTH(FIFO_DEPTH),
          .WIDTH(CHUNK_W)
      ) u_out_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear  (1'b0),
          .s_valid(out_valid),
          .s_ready(chunk_in_ready[gc]),
          .s_data (fifo_in[gc*CHUNK_W+:CHUNK_W]),
          .m_valid(chunk_out_valid[gc]),
          .m_ready(m_ch_ready),
          .m_data (fifo_word[gc*CHUNK_W+:CHUNK_W]),
          .level  (chunk_level[gc*LEVEL_W+:LEVEL_W])
      );
    end
  endgenerate

  assign m_ch_valid = chunk_out_valid[0];
  assign fifo_level = chunk_level[0+:LEVEL_W];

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

  wire staged = p0_valid_reg || p1_valid_reg || p2_valid_reg || p3_valid_reg || f_valid_reg;

  assign ip_busy = in_valid || staged || (inflight_reg != {LEVEL_W{1'b0}}) || m_ch_valid;

endmodule
