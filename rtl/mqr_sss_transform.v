`include "mqr_defs.vh"

module mqr_sss_transform #(
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input  wire                   start,
    input  wire [`MQR_ROOT_W-1:0] root,
    input  wire                   tdd,
    output wire                   done,

    output wire                     rd_en,
    output wire [             10:0] rd_addr,
    input  wire [`MQR_SAMPLE_W-1:0] rd_data,

    input  wire         g_rd_en,
    input  wire [  4:0] g_rd_addr,
    output wire [199:0] g_rd_data
);

  localparam integer IQ_W = `MQR_IQ_W;
  localparam integer PROD_W = 2 * IQ_W;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer ACC_W = 40;
  localparam integer BIN_W = 18;
  localparam integer SHIFT_W = 5;
  localparam integer EST_SHIFT = 14;
  localparam integer MUL_W = BIN_W + 18;
  localparam integer ROUND_W = MUL_W + 2;
  localparam integer G_W = 25;
  localparam integer GA_W = 23;
  localparam integer G_WORD_W = 8 * G_W;
  localparam [5:0] POSITION_LAST = 6'd61;
  localparam [1:0] WINDOW_LAST = 2'd2;
  localparam integer LAST_ANT_INDEX = NUM_ANTENNAS - 1;
  localparam [`MQR_ANT_W-1:0] LAST_ANT = LAST_ANT_INDEX[`MQR_ANT_W-1:0];
  localparam [8:0] PSS_BASE = 9'd256;
  localparam [8:0] SSS_NORMAL_FDD = 9'd23;
  localparam [8:0] SSS_NORMAL_TDD = 9'd68;
  localparam signed [ROUND_W-1:0] EST_ROUND = 1 <<< (EST_SHIFT - 1);
  localparam signed [BIN_W-1:0] BIN_MAX = 18'sd131071;
  localparam signed [BIN_W-1:0] BIN_MIN = -18'sd131071;
  localparam signed [ACC_W-1:0] BIN_ABOVE = 131072;
  localparam signed [ACC_W-1:0] BIN_BELOW = -131071;
  localparam signed [ROUND_W-EST_SHIFT-1:0] EST_MAX = 131071;
  localparam signed [ROUND_W-EST_SHIFT-1:0] EST_MIN = -131071;

  // issue counters
  reg         active_reg;
  reg  [ 6:0] sample_reg;
  reg  [ 1:0] window_reg;
  reg  [ 1:0] ant_reg;
  reg  [ 5:0] position_reg;
  reg  [ 9:0] twiddle_index_reg;

  // fine frequency estimate
  wire        estimate_done;
  wire [ 3:0] estimate;
  wire [ 4:0] bin_shift;
  wire        est_rd_en;
  wire [10:0] est_rd_addr;

  mqr_sss_freq_est #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_freq_est (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .start    (start),
      .root     (root),
      .done     (estimate_done),
      .estimate (estimate),
      .bin_shift(bin_shift),
      .rd_en    (est_rd_en),
      .rd_addr  (est_rd_addr),
      .rd_data  (rd_data)
  );

  wire last_sample = (sample_reg == 7'd127);
  wire last_window = (window_reg == WINDOW_LAST);
  wire last_ant = (ant_reg == LAST_ANT);
  wire last_position = (position_reg == POSITION_LAST);
  wire [6:0] bin = (position_reg <= 6'd30) ? {1'b0, position_reg} + 7'd97 :
      {1'b0, position_reg} - 7'd30;
  wire [9:0] twiddle_step = {bin, 3'b000} + {{6{estimate[3]}}, estimate};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      active_reg        <= 1'b0;
      sample_reg        <= 7'd0;
      window_reg        <= 2'd0;
      ant_reg           <= 2'd0;
      position_reg      <= 6'd0;
      twiddle_index_reg <= 10'd0;
    end else if (estimate_done) begin
      active_reg        <= 1'b1;
      sample_reg        <= 7'd0;
      window_reg        <= 2'd0;
      ant_reg           <= 2'd0;
      position_reg      <= 6'd0;
      twiddle_index_reg <= 10'd0;
    end else if (active_reg) begin
      sample_reg        <= sample_reg + 7'd1;
      twiddle_index_reg <= last_sample ? 10'd0 : twiddle_index_reg + twiddle_step;
      if (last_sample) begin
        window_reg <= last_window ? 2'd0 : window_reg + 2'd1;
        if (last_window) begin
          ant_reg <= last_ant ? 2'd0 : ant_reg + 2'd1;
          if (last_ant) begin
            position_reg <= position_reg + 6'd1;
            if (last_position) begin
              active_reg <= 1'b0;
            end
          end
        end
      end
    end
  end

  reg [8:0] window_base;

  always @(*) begin
    case (window_reg)
      2'd0: window_base = PSS_BASE;
      2'd1: window_base = tdd ? SSS_NORMAL_TDD : SSS_NORMAL_FDD;
      default: window_base = 9'd0;
    endcase
  end

  assign rd_en   = active_reg || est_rd_en;
  assign rd_addr = est_rd_en ? est_rd_addr : {ant_reg, window_base + {2'd0, sample_reg}};

  wire [`MQR_SAMPLE_W-1:0] twiddle;

  mqr_sss_twiddle u_twiddle (
      .clk (clk),
      .en  (active_reg),
      .addr(twiddle_index_reg),
      .data(twiddle)
  );

  // control pipeline: valid, first, last, window, ant, position
  localparam integer CTL_W = 3 + 2 + 2 + 6;
  reg [CTL_W-1:0] ctl0_reg;
  reg [CTL_W-1:0] ctl_read_reg;
  reg [CTL_W-1:0] ctl1_reg;
  reg [CTL_W-1:0] ctl2_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ctl0_reg     <= {CTL_W{1'b0}};
      ctl_read_reg <= {CTL_W{1'b0}};
      ctl1_reg     <= {CTL_W{1'b0}};
      ctl2_reg     <= {CTL_W{1'b0}};
    end else begin
      ctl0_reg     <= {active_reg, sample_reg == 7'd0, last_sample, window_reg, ant_reg, position_reg};
      ctl_read_reg <= ctl0_reg;
      ctl1_reg     <= ctl_read_reg;
      ctl2_reg     <= ctl1_reg;
    end
  end

  // the capture word is registered ahead of the multipliers, because the
  // macro select of the capture store leaves too little of the cycle for them
  reg [`MQR_SAMPLE_W-1:0] sample_word_reg;
  reg [`MQR_SAMPLE_W-1:0] twiddle_word_reg;

  always @(posedge clk) begin
    sample_word_reg  <= rd_data;
    twiddle_word_reg <= twiddle;
  end

  // products
  wire signed [  IQ_W-1:0] x_i = sample_word_reg[IQ_W-1:0];
  wire signed [  IQ_W-1:0] x_q = sample_word_reg[`MQR_SAMPLE_W-1:IQ_W];
  wire signed [  IQ_W-1:0] w_i = twiddle_word_reg[IQ_W-1:0];
  wire signed [  IQ_W-1:0] w_q = twiddle_word_reg[`MQR_SAMPLE_W-1:IQ_W];

  reg signed  [PROD_W-1:0] prod_ii_reg;
  reg signed  [PROD_W-1:0] prod_qq_reg;
  reg signed  [PROD_W-1:0] prod_iq_reg;
  reg signed  [PROD_W-1:0] prod_qi_reg;
  reg signed  [TERM_W-1:0] term_i_reg;
  reg signed  [TERM_W-1:0] term_q_reg;
  reg signed  [ ACC_W-1:0] acc_i_reg;
  reg signed  [ ACC_W-1:0] acc_q_reg;

  always @(posedge clk) begin
    prod_ii_reg <= x_i * w_i;
    prod_qq_reg <= x_q * w_q;
    prod_iq_reg <= x_i * w_q;
    prod_qi_reg <= x_q * w_i;
    term_i_reg  <= prod_ii_reg - prod_qq_reg;
    term_q_reg  <= prod_iq_reg + prod_qi_reg;
  end

  // bin accumulate
  always @(posedge clk) begin
    if (ctl2_reg[CTL_W-1]) begin
      if (ctl2_reg[CTL_W-2]) begin
        acc_i_reg <= {{(ACC_W - TERM_W) {term_i_reg[TERM_W-1]}}, term_i_reg};
        acc_q_reg <= {{(ACC_W - TERM_W) {term_q_reg[TERM_W-1]}}, term_q_reg};
      end else begin
        acc_i_reg <= acc_i_reg + {{(ACC_W - TERM_W) {term_i_reg[TERM_W-1]}}, term_i_reg};
        acc_q_reg <= acc_q_reg + {{(ACC_W - TERM_W) {term_q_reg[TERM_W-1]}}, term_q_reg};
      end
    end
  end

  reg [CTL_W-1:0] ctl3_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ctl3_reg <= {CTL_W{1'b0}};
    end else begin
      ctl3_reg <= ctl2_reg;
    end
  end

  // bin scale of the capture
  // the rounding term and the clamp limits are held in registers so that the
  // bin stage only adds, compares and shifts
  reg        [SHIFT_W-1:0] shift_reg;
  reg signed [  ACC_W-1:0] round_reg;
  reg signed [  ACC_W-1:0] above_reg;
  reg signed [  ACC_W-1:0] below_reg;

  always @(posedge clk) begin
    if (estimate_done) begin
      shift_reg <= bin_shift;
      round_reg <= {{(ACC_W - 1) {1'b0}}, 1'b1} <<< (bin_shift - 1'b1);
      above_reg <= BIN_ABOVE <<< bin_shift;
      below_reg <= BIN_BELOW <<< bin_shift;
    end
  end

  // bin round and clamp
  wire signed [ACC_W-1:0] bin_i_round = acc_i_reg + round_reg;
  wire signed [ACC_W-1:0] bin_q_round = acc_q_reg + round_reg;
  // the high bits of the shifted sum are covered by the limit compares
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W-1:0] bin_i_full = bin_i_round >>> shift_reg;
  wire signed [ACC_W-1:0] bin_q_full = bin_q_round >>> shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  function [BIN_W-1:0] clamp_bin;
    input signed [ACC_W-1:0] value;
    input signed [ACC_W-1:0] shifted;
    input signed [ACC_W-1:0] above;
    input signed [ACC_W-1:0] below;
    begin
      if (value >= above) begin
        clamp_bin = BIN_MAX;
      end else if (value < below) begin
        clamp_bin = BIN_MIN;
      end else begin
        clamp_bin = shifted[BIN_W-1:0];
      end
    end
  endfunction

  reg                    bin_valid_reg;
  reg        [      1:0] bin_window_reg;
  reg        [      1:0] bin_ant_reg;
  reg        [      5:0] bin_position_reg;
  reg signed [BIN_W-1:0] bin_i_reg;
  reg signed [BIN_W-1:0] bin_q_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      bin_valid_reg <= 1'b0;
    end else begin
      bin_valid_reg <= ctl3_reg[CTL_W-1] && ctl3_reg[CTL_W-3];
    end
    if (ctl3_reg[CTL_W-1] && ctl3_reg[CTL_W-3]) begin
      bin_window_reg   <= ctl3_reg[9:8];
      bin_ant_reg      <= ctl3_reg[7:6];
      bin_position_reg <= ctl3_reg[5:0];
      bin_i_reg        <= clamp_bin(bin_i_round, bin_i_full, above_reg, below_reg);
      bin_q_reg        <= clamp_bin(bin_q_round, bin_q_full, above_reg, below_reg);
    end
  end

  // conjugate pss of the root
  wire [`MQR_SAMPLE_W-1:0] pss_conj;

  // the rom takes its position from stage 3, a cycle ahead of the bin register,
  // so its word arrives together with the bin
  mqr_sss_pss_conj u_pss_conj (
      .clk (clk),
      .en  (1'b1),
      .addr({root, ctl3_reg[5:0]}),
      .data(pss_conj)
  );

  // channel estimate and weighting share one complex multiplier
  reg signed [BIN_W-1:0] est_i_reg;
  reg signed [BIN_W-1:0] est_q_reg;

  wire is_pss = (bin_window_reg == 2'd0);
  wire signed [BIN_W-1:0] mul_a_i = is_pss ? bin_i_reg : est_i_reg;
  wire signed [BIN_W-1:0] mul_a_q = is_pss ? bin_q_reg : -est_q_reg;
  wire signed [BIN_W-1:0] mul_b_i = is_pss ?
      {{(BIN_W - IQ_W) {pss_conj[IQ_W-1]}}, pss_conj[IQ_W-1:0]} : bin_i_reg;
  wire signed [BIN_W-1:0] mul_b_q = is_pss ?
      {{(BIN_W - IQ_W) {pss_conj[`MQR_SAMPLE_W-1]}}, pss_conj[`MQR_SAMPLE_W-1:IQ_W]} : bin_q_reg;

  // operands are registered because the window select and the negation do not
  // fit ahead of the multiplier in one cycle
  reg signed [BIN_W-1:0] op_a_i_reg;
  reg signed [BIN_W-1:0] op_a_q_reg;
  reg signed [BIN_W-1:0] op_b_i_reg;
  reg signed [BIN_W-1:0] op_b_q_reg;
  reg [1:0] op_window_reg;
  reg [1:0] op_ant_reg;
  reg [5:0] op_position_reg;
  reg op_valid_reg;

  always @(posedge clk) begin
    op_a_i_reg      <= mul_a_i;
    op_a_q_reg      <= mul_a_q;
    op_b_i_reg      <= mul_b_i;
    op_b_q_reg      <= mul_b_q;
    op_window_reg   <= bin_window_reg;
    op_ant_reg      <= bin_ant_reg;
    op_position_reg <= bin_position_reg;
  end

  // each b operand is split in a signed high part and an unsigned low part of
  // LOW_W bits, so that the multipliers of the first cycle stay short
  localparam integer LOW_W = 9;
  localparam integer HIGH_W = BIN_W - LOW_W;
  localparam integer PH_W = BIN_W + HIGH_W;
  localparam integer PL_W = BIN_W + LOW_W + 1;

  wire signed [HIGH_W-1:0] op_b_i_high = op_b_i_reg[BIN_W-1:LOW_W];
  wire signed [HIGH_W-1:0] op_b_q_high = op_b_q_reg[BIN_W-1:LOW_W];
  wire signed [   LOW_W:0] op_b_i_low = $signed({1'b0, op_b_i_reg[LOW_W-1:0]});
  wire signed [   LOW_W:0] op_b_q_low = $signed({1'b0, op_b_q_reg[LOW_W-1:0]});

  // partial products
  reg                      pp_valid_reg;
  reg         [       1:0] pp_window_reg;
  reg         [       1:0] pp_ant_reg;
  reg         [       5:0] pp_position_reg;
  reg signed  [  PH_W-1:0] pp_ii_high_reg;
  reg signed  [  PH_W-1:0] pp_qq_high_reg;
  reg signed  [  PH_W-1:0] pp_iq_high_reg;
  reg signed  [  PH_W-1:0] pp_qi_high_reg;
  reg signed  [  PL_W-1:0] pp_ii_low_reg;
  reg signed  [  PL_W-1:0] pp_qq_low_reg;
  reg signed  [  PL_W-1:0] pp_iq_low_reg;
  reg signed  [  PL_W-1:0] pp_qi_low_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      op_valid_reg <= 1'b0;
      pp_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= bin_valid_reg;
      pp_valid_reg <= op_valid_reg;
    end
    pp_window_reg   <= op_window_reg;
    pp_ant_reg      <= op_ant_reg;
    pp_position_reg <= op_position_reg;
    pp_ii_high_reg  <= op_a_i_reg * op_b_i_high;
    pp_qq_high_reg  <= op_a_q_reg * op_b_q_high;
    pp_iq_high_reg  <= op_a_i_reg * op_b_q_high;
    pp_qi_high_reg  <= op_a_q_reg * op_b_i_high;
    pp_ii_low_reg   <= op_a_i_reg * op_b_i_low;
    pp_qq_low_reg   <= op_a_q_reg * op_b_q_low;
    pp_iq_low_reg   <= op_a_i_reg * op_b_q_low;
    pp_qi_low_reg   <= op_a_q_reg * op_b_i_low;
  end

  // exact product: a * (b_high * 2^LOW_W + b_low)
  function automatic signed [MUL_W-1:0] join_parts;
    input signed [PH_W-1:0] high;
    input signed [PL_W-1:0] low;
    begin
      join_parts = $signed({high, {LOW_W{1'b0}}}) + $signed({{(MUL_W - PL_W) {low[PL_W-1]}}, low});
    end
  endfunction

  reg                    m0_valid_reg;
  reg        [      1:0] m0_window_reg;
  reg        [      1:0] m0_ant_reg;
  reg        [      5:0] m0_position_reg;
  reg signed [MUL_W-1:0] mul_ii_reg;
  reg signed [MUL_W-1:0] mul_qq_reg;
  reg signed [MUL_W-1:0] mul_iq_reg;
  reg signed [MUL_W-1:0] mul_qi_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      m0_valid_reg <= 1'b0;
    end else begin
      m0_valid_reg <= pp_valid_reg;
    end
    m0_window_reg   <= pp_window_reg;
    m0_ant_reg      <= pp_ant_reg;
    m0_position_reg <= pp_position_reg;
    mul_ii_reg      <= join_parts(pp_ii_high_reg, pp_ii_low_reg);
    mul_qq_reg      <= join_parts(pp_qq_high_reg, pp_qq_low_reg);
    mul_iq_reg      <= join_parts(pp_iq_high_reg, pp_iq_low_reg);
    mul_qi_reg      <= join_parts(pp_qi_high_reg, pp_qi_low_reg);
  end

  wire signed [          ROUND_W-1:0] mul_ii = {{2{mul_ii_reg[MUL_W-1]}}, mul_ii_reg};
  wire signed [          ROUND_W-1:0] mul_qq = {{2{mul_qq_reg[MUL_W-1]}}, mul_qq_reg};
  wire signed [          ROUND_W-1:0] mul_iq = {{2{mul_iq_reg[MUL_W-1]}}, mul_iq_reg};
  wire signed [          ROUND_W-1:0] mul_qi = {{2{mul_qi_reg[MUL_W-1]}}, mul_qi_reg};

  // the rounded-off bits are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [          ROUND_W-1:0] prod_i = mul_ii - mul_qq + EST_ROUND;
  wire signed [          ROUND_W-1:0] prod_q = mul_iq + mul_qi + EST_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                                 m1_valid_reg;
  reg         [                  1:0] m1_window_reg;
  reg         [                  1:0] m1_ant_reg;
  reg         [                  5:0] m1_position_reg;
  reg signed  [ROUND_W-EST_SHIFT-1:0] scaled_i_reg;
  reg signed  [ROUND_W-EST_SHIFT-1:0] scaled_q_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      m1_valid_reg <= 1'b0;
    end else begin
      m1_valid_reg <= m0_valid_reg;
    end
    m1_window_reg   <= m0_window_reg;
    m1_ant_reg      <= m0_ant_reg;
    m1_position_reg <= m0_position_reg;
    scaled_i_reg    <= prod_i[ROUND_W-1:EST_SHIFT];
    scaled_q_reg    <= prod_q[ROUND_W-1:EST_SHIFT];
  end

  // estimate register and antenna sums
  reg signed [G_W-1:0] g_sum_i_reg[0:1];
  reg signed [G_W-1:0] g_sum_q_reg[0:1];
  reg signed [G_W-1:0] g_even_reg[0:3];

  wire m1_sss = (m1_window_reg != 2'd0);
  wire m1_cp = (m1_window_reg == 2'd2);
  wire signed [G_W-1:0] ga_i = {{(G_W - GA_W) {scaled_i_reg[GA_W-1]}}, scaled_i_reg[GA_W-1:0]};
  wire signed [G_W-1:0] ga_q = {{(G_W - GA_W) {scaled_q_reg[GA_W-1]}}, scaled_q_reg[GA_W-1:0]};
  wire signed [G_W-1:0] g_next_i = (m1_ant_reg == 2'd0) ? ga_i : g_sum_i_reg[m1_cp] + ga_i;
  wire signed [G_W-1:0] g_next_q = (m1_ant_reg == 2'd0) ? ga_q : g_sum_q_reg[m1_cp] + ga_q;

  function [BIN_W-1:0] clamp_est;
    input signed [ROUND_W-EST_SHIFT-1:0] value;
    begin
      if (value > EST_MAX) begin
        clamp_est = EST_MAX[BIN_W-1:0];
      end else if (value < EST_MIN) begin
        clamp_est = EST_MIN[BIN_W-1:0];
      end else begin
        clamp_est = value[BIN_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (m1_valid_reg && !m1_sss) begin
      est_i_reg <= clamp_est(scaled_i_reg);
      est_q_reg <= clamp_est(scaled_q_reg);
    end
    if (m1_valid_reg && m1_sss) begin
      g_sum_i_reg[m1_cp] <= g_next_i;
      g_sum_q_reg[m1_cp] <= g_next_q;
    end
  end

  // store pairs of positions
  wire                word_ready = m1_valid_reg && m1_cp && (m1_ant_reg == LAST_ANT);
  wire                odd_position = m1_position_reg[0];
  reg                 g_wr_en_reg;
  reg  [         4:0] g_wr_addr_reg;
  reg  [G_WORD_W-1:0] g_wr_data_reg;

  always @(posedge clk) begin
    if (word_ready && !odd_position) begin
      g_even_reg[0] <= g_sum_i_reg[0];
      g_even_reg[1] <= g_sum_q_reg[0];
      g_even_reg[2] <= g_next_i;
      g_even_reg[3] <= g_next_q;
    end
    g_wr_addr_reg <= m1_position_reg[5:1];
    g_wr_data_reg <= {
      g_next_q,
      g_next_i,
      g_even_reg[3],
      g_even_reg[2],
      g_sum_q_reg[0],
      g_sum_i_reg[0],
      g_even_reg[1],
      g_even_reg[0]
    };
  end

  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      g_wr_en_reg <= 1'b0;
      done_reg    <= 1'b0;
    end else begin
      g_wr_en_reg <= word_ready && odd_position;
      done_reg    <= word_ready && (m1_position_reg == POSITION_LAST);
    end
  end

  genvar cp;
  generate
    for (cp = 0; cp < 2; cp = cp + 1) begin : g_cp
      mqr_ram_2p #(
          .DEPTH(32),
          .WIDTH(G_WORD_W / 2)
      ) u_weighted_ram (
          .clk    (clk),
          .wr_en  (g_wr_en_reg),
          .wr_addr(g_wr_addr_reg),
          .wr_data(g_wr_data_reg[cp*G_WORD_W/2+:G_WORD_W/2]),
          .rd_en  (g_rd_en),
          .rd_addr(g_rd_addr),
          .rd_data(g_rd_data[cp*G_WORD_W/2+:G_WORD_W/2])
      );
    end
  endgenerate

  assign done = done_reg;

endmodule
