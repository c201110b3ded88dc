`include "mqr_defs.vh"

module mqr_sss_freq_est #(
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input  wire                   start,
    input  wire [`MQR_ROOT_W-1:0] root,
    output wire                   done,
    output wire [            3:0] estimate,
    output wire [            4:0] bin_shift,

    output wire                     rd_en,
    output wire [             10:0] rd_addr,
    input  wire [`MQR_SAMPLE_W-1:0] rd_data
);

  localparam integer IQ_W = `MQR_IQ_W;
  localparam integer REP_W = 8;
  localparam integer PROD_W = IQ_W + REP_W;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer HALF_W = TERM_W + 6;
  localparam integer NORM_W = 18;
  localparam integer CROSS_W = 2 * NORM_W;
  localparam integer SUM_W = 40;
  localparam integer ANGLE_W = 16;
  localparam integer EST_W = 4;
  localparam integer SQUARE_W = 2 * IQ_W - 1;
  localparam integer POWER_TERM_W = SQUARE_W + 1;
  localparam integer POWER_W = 41;
  localparam integer PAIRS = (POWER_W + 1) / 2;
  localparam integer SHIFT_W = 5;
  localparam integer ENTRIES = 2 * NUM_ANTENNAS;
  localparam integer ENTRY_SLOTS = 8;
  localparam integer LAST_READ_INDEX = 128 * NUM_ANTENNAS - 1;
  localparam [8:0] LAST_READ = LAST_READ_INDEX[8:0];
  localparam [4:0] HALF_SHIFTS = 5'd13;
  localparam [4:0] SUM_CYCLES = 5'd19;
  localparam integer LAST_ANT_INDEX = NUM_ANTENNAS - 1;
  localparam [1:0] LAST_ANT = LAST_ANT_INDEX[1:0];
  localparam signed [HALF_W-1:0] NORM_MAX = (1 <<< (NORM_W - 1)) - 1;
  localparam signed [HALF_W-1:0] NORM_MIN = -(1 <<< (NORM_W - 1));
  localparam signed [SUM_W-1:0] CORDIC_MAX = (1 <<< 23) - 1;
  localparam signed [SUM_W-1:0] CORDIC_MIN = -(1 <<< 23);
  localparam signed [ANGLE_W:0] EST_ROUND = 17'sd2048;
  localparam signed [ANGLE_W-12:0] EST_MAX = 5'sd4;
  localparam signed [ANGLE_W-12:0] EST_MIN = -5'sd4;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_NORM_HALF = 3'd3;
  localparam [2:0] ST_CROSS = 3'd4;
  localparam [2:0] ST_NORM_SUM = 3'd5;
  localparam [2:0] ST_ANGLE = 3'd6;

  // sequence
  reg  [2:0] state_reg;
  reg  [8:0] read_reg;
  reg  [4:0] count_reg;
  reg  [1:0] ant_reg;
  wire       angle_valid;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg <= ST_IDLE;
      read_reg  <= 9'd0;
      count_reg <= 5'd0;
      ant_reg   <= 2'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_READ;
            read_reg  <= 9'd0;
          end
        end
        ST_READ: begin
          read_reg <= read_reg + 9'd1;
          if (read_reg == LAST_READ) begin
            state_reg <= ST_DRAIN;
            count_reg <= 5'd0;
          end
        end
        ST_DRAIN: begin
          count_reg <= count_reg + 5'd1;
          if (count_reg == 5'd3) begin
            state_reg <= ST_NORM_HALF;
            count_reg <= 5'd0;
          end
        end
        ST_NORM_HALF: begin
          count_reg <= count_reg + 5'd1;
          if (count_reg == HALF_SHIFTS - 5'd1) begin
            state_reg <= ST_CROSS;
            count_reg <= 5'd0;
            ant_reg   <= 2'd0;
          end
        end
        ST_CROSS: begin
          ant_reg <= ant_reg + 2'd1;
          if (ant_reg == LAST_ANT) begin
            state_reg <= ST_NORM_SUM;
            count_reg <= 5'd0;
          end
        end
        ST_NORM_SUM: begin
          count_reg <= count_reg + 5'd1;
          if (count_reg == SUM_CYCLES - 5'd1) begin
            state_reg <= ST_ANGLE;
          end
        end
        ST_ANGLE: begin
          if (angle_valid) begin
            state_reg <= ST_IDLE;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // reads of the pss windows
  wire [1:0] read_ant = read_reg[8:7];
  wire [6:0] read_sample = read_reg[6:0];
  wire reading = (state_reg == ST_READ);
  wire [3:0] replica_base = {2'd0, root} + {1'b0, root, 1'b0} + 4'd1;

  assign rd_en   = reading;
  assign rd_addr = {read_ant, 2'b10, read_sample};

  wire [127:0] replica_word;

  mqr_pss_replica u_replica (
      .clk (clk),
      .en  (reading),
      .addr({replica_base, read_sample[3:0]}),
      .data(replica_word)
  );

  // control pipeline: valid, half, first, last, ant, lane
  reg r0_valid_reg;
  reg r0_half_reg;
  reg r0_first_reg;
  reg r0_last_reg;
  reg [1:0] r0_ant_reg;
  reg [2:0] r0_lane_reg;
  reg r1_valid_reg;
  reg r1_half_reg;
  reg r1_first_reg;
  reg r1_last_reg;
  reg [1:0] r1_ant_reg;
  reg r2_valid_reg;
  reg r2_half_reg;
  reg r2_first_reg;
  reg r2_last_reg;
  reg [1:0] r2_ant_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      r0_valid_reg <= 1'b0;
      r1_valid_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
    end else begin
      r0_valid_reg <= reading;
      r1_valid_reg <= r0_valid_reg;
      r2_valid_reg <= r1_valid_reg;
    end
    r0_half_reg  <= read_sample[6];
    r0_first_reg <= (read_sample[5:0] == 6'd0);
    r0_last_reg  <= (read_sample[5:0] == 6'd63);
    r0_ant_reg   <= read_ant;
    r0_lane_reg  <= read_sample[6:4];
    r1_half_reg  <= r0_half_reg;
    r1_first_reg <= r0_first_reg;
    r1_last_reg  <= r0_last_reg;
    r1_ant_reg   <= r0_ant_reg;
    r2_half_reg  <= r1_half_reg;
    r2_first_reg <= r1_first_reg;
    r2_last_reg  <= r1_last_reg;
    r2_ant_reg   <= r1_ant_reg;
  end

  // products with the replica
  wire [15:0] replica_tap = replica_word[16*r0_lane_reg+:16];
  wire signed [IQ_W-1:0] x_i = rd_data[IQ_W-1:0];
  wire signed [IQ_W-1:0] x_q = rd_data[`MQR_SAMPLE_W-1:IQ_W];
  wire signed [REP_W-1:0] p_i = replica_tap[REP_W-1:0];
  wire signed [REP_W-1:0] p_q = replica_tap[2*REP_W-1:REP_W];

  reg signed [PROD_W-1:0] prod_ii_reg;
  reg signed [PROD_W-1:0] prod_qq_reg;
  reg signed [PROD_W-1:0] prod_iq_reg;
  reg signed [PROD_W-1:0] prod_qi_reg;
  reg signed [TERM_W-1:0] term_i_reg;
  reg signed [TERM_W-1:0] term_q_reg;

  always @(posedge clk) begin
    prod_ii_reg <= x_i * p_i;
    prod_qq_reg <= x_q * p_q;
    prod_iq_reg <= x_i * p_q;
    prod_qi_reg <= x_q * p_i;
    term_i_reg  <= {prod_ii_reg[PROD_W-1], prod_ii_reg} - {prod_qq_reg[PROD_W-1], prod_qq_reg};
    term_q_reg  <= {prod_iq_reg[PROD_W-1], prod_iq_reg} + {prod_qi_reg[PROD_W-1], prod_qi_reg};
  end

  // power of the windows
  // the samples are registered again because a square does not fit behind
  // the memory output in one cycle
  reg sample_valid_reg;
  reg square_valid_reg;
  reg power_valid_reg;
  reg signed [IQ_W-1:0] sample_i_reg;
  reg signed [IQ_W-1:0] sample_q_reg;
  reg signed [2*IQ_W-1:0] square_i_reg;
  reg signed [2*IQ_W-1:0] square_q_reg;
  reg [POWER_TERM_W-1:0] power_term_reg;
  reg [POWER_W-1:0] power_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      sample_valid_reg <= 1'b0;
      square_valid_reg <= 1'b0;
      power_valid_reg  <= 1'b0;
    end else begin
      sample_valid_reg <= r0_valid_reg;
      square_valid_reg <= sample_valid_reg;
      power_valid_reg  <= square_valid_reg;
    end
    sample_i_reg   <= x_i;
    sample_q_reg   <= x_q;
    square_i_reg   <= sample_i_reg * sample_i_reg;
    square_q_reg   <= sample_q_reg * sample_q_reg;
    power_term_reg <= {1'b0, square_i_reg[SQUARE_W-1:0]} + {1'b0, square_q_reg[SQUARE_W-1:0]};
    if (start && (state_reg == ST_IDLE)) begin
      power_reg <= {POWER_W{1'b0}};
    end else if (power_valid_reg) begin
      power_reg <= power_reg + {{(POWER_W - POWER_TERM_W) {1'b0}}, power_term_reg};
    end
  end

  // bin shift: half the index of the leading one, at least 1
  reg [PAIRS-1:0] power_pairs;
  reg [SHIFT_W-1:0] shift_next;
  integer pair_index;

  always @(*) begin
    for (pair_index = 0; pair_index < PAIRS; pair_index = pair_index + 1) begin
      if (2 * pair_index + 1 < POWER_W) begin
        power_pairs[pair_index] = power_reg[2*pair_index] | power_reg[2*pair_index+1];
      end else begin
        power_pairs[pair_index] = power_reg[2*pair_index];
      end
    end
    shift_next = {{(SHIFT_W - 1) {1'b0}}, 1'b1};
    for (pair_index = 2; pair_index < PAIRS; pair_index = pair_index + 1) begin
      if (power_pairs[pair_index]) begin
        shift_next = pair_index[SHIFT_W-1:0];
      end
    end
  end

  reg [SHIFT_W-1:0] bin_shift_reg;

  // the power is complete from the first cycle of the normalization
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      bin_shift_reg <= {{(SHIFT_W - 1) {1'b0}}, 1'b1};
    end else if (state_reg == ST_NORM_HALF) begin
      bin_shift_reg <= shift_next;
    end
  end

  // half sums per antenna
  reg signed [HALF_W-1:0] acc_i_reg;
  reg signed [HALF_W-1:0] acc_q_reg;
  reg signed [HALF_W-1:0] half_i_reg[0:ENTRY_SLOTS-1];
  reg signed [HALF_W-1:0] half_q_reg[0:ENTRY_SLOTS-1];

  wire signed [HALF_W-1:0] term_i_wide = {{(HALF_W - TERM_W) {term_i_reg[TERM_W-1]}}, term_i_reg};
  wire signed [HALF_W-1:0] term_q_wide = {{(HALF_W - TERM_W) {term_q_reg[TERM_W-1]}}, term_q_reg};
  wire signed [HALF_W-1:0] acc_i_next = r2_first_reg ? term_i_wide : acc_i_reg + term_i_wide;
  wire signed [HALF_W-1:0] acc_q_next = r2_first_reg ? term_q_wide : acc_q_reg + term_q_wide;
  wire [2:0] entry = {r2_ant_reg, r2_half_reg};

  // every entry is shifted while any of them lies outside 18 bits
  reg half_fits;
  integer check;

  always @(*) begin
    half_fits = 1'b1;
    for (check = 0; check < ENTRIES; check = check + 1) begin
      if ((half_i_reg[check] > NORM_MAX) || (half_i_reg[check] < NORM_MIN) ||
          (half_q_reg[check] > NORM_MAX) || (half_q_reg[check] < NORM_MIN)) begin
        half_fits = 1'b0;
      end
    end
  end

  integer shift_entry;

  always @(posedge clk) begin
    if (r2_valid_reg) begin
      acc_i_reg <= acc_i_next;
      acc_q_reg <= acc_q_next;
      if (r2_last_reg) begin
        half_i_reg[entry] <= acc_i_next;
        half_q_reg[entry] <= acc_q_next;
      end
    end else if ((state_reg == ST_NORM_HALF) && !half_fits) begin
      for (shift_entry = 0; shift_entry < ENTRIES; shift_entry = shift_entry + 1) begin
        half_i_reg[shift_entry] <= half_i_reg[shift_entry] >>> 1;
        half_q_reg[shift_entry] <= half_q_reg[shift_entry] >>> 1;
      end
    end
  end

  // second half times conjugate first half
  wire signed [HALF_W-1:0] first_i = half_i_reg[{ant_reg, 1'b0}];
  wire signed [HALF_W-1:0] first_q = half_q_reg[{ant_reg, 1'b0}];
  wire signed [HALF_W-1:0] second_i = half_i_reg[{ant_reg, 1'b1}];
  wire signed [HALF_W-1:0] second_q = half_q_reg[{ant_reg, 1'b1}];

  // only the 18 low bits remain after the shifts
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HALF_W-1:0] unused_high = first_i ^ first_q ^ second_i ^ second_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // each a operand is split in a signed high part and an unsigned low part of
  // LOW_W bits, so that the multipliers of the first cycle stay short
  localparam integer LOW_W = 9;
  localparam integer HIGH_W = NORM_W - LOW_W;
  localparam integer PH_W = NORM_W + HIGH_W;
  localparam integer PL_W = NORM_W + LOW_W + 1;

  reg select_valid_reg;
  reg signed [NORM_W-1:0] a_i_reg;
  reg signed [NORM_W-1:0] a_q_reg;
  reg signed [NORM_W-1:0] b_i_reg;
  reg signed [NORM_W-1:0] b_q_reg;

  wire signed [HIGH_W-1:0] a_i_high = a_i_reg[NORM_W-1:LOW_W];
  wire signed [HIGH_W-1:0] a_q_high = a_q_reg[NORM_W-1:LOW_W];
  wire signed [LOW_W:0] a_i_low = $signed({1'b0, a_i_reg[LOW_W-1:0]});
  wire signed [LOW_W:0] a_q_low = $signed({1'b0, a_q_reg[LOW_W-1:0]});

  reg part_valid_reg;
  reg signed [PH_W-1:0] part_ii_high_reg;
  reg signed [PH_W-1:0] part_qq_high_reg;
  reg signed [PH_W-1:0] part_iq_high_reg;
  reg signed [PH_W-1:0] part_qi_high_reg;
  reg signed [PL_W-1:0] part_ii_low_reg;
  reg signed [PL_W-1:0] part_qq_low_reg;
  reg signed [PL_W-1:0] part_iq_low_reg;
  reg signed [PL_W-1:0] part_qi_low_reg;
  reg cross_valid_reg;
  reg signed [CROSS_W-1:0] cross_ii_reg;
  reg signed [CROSS_W-1:0] cross_qq_reg;
  reg signed [CROSS_W-1:0] cross_iq_reg;
  reg signed [CROSS_W-1:0] cross_qi_reg;

  // exact product: b * (a_high * 2^LOW_W + a_low)
  function automatic signed [CROSS_W-1:0] join_parts;
    input signed [PH_W-1:0] high;
    input signed [PL_W-1:0] low;
    begin
      join_parts = $signed({high, {LOW_W{1'b0}}}) +
          $signed({{(CROSS_W - PL_W) {low[PL_W-1]}}, low});
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      select_valid_reg <= 1'b0;
      part_valid_reg   <= 1'b0;
      cross_valid_reg  <= 1'b0;
    end else begin
      select_valid_reg <= (state_reg == ST_CROSS);
      part_valid_reg   <= select_valid_reg;
      cross_valid_reg  <= part_valid_reg;
    end
    a_i_reg          <= first_i[NORM_W-1:0];
    a_q_reg          <= first_q[NORM_W-1:0];
    b_i_reg          <= second_i[NORM_W-1:0];
    b_q_reg          <= second_q[NORM_W-1:0];
    part_ii_high_reg <= b_i_reg * a_i_high;
    part_qq_high_reg <= b_q_reg * a_q_high;
    part_iq_high_reg <= b_q_reg * a_i_high;
    part_qi_high_reg <= b_i_reg * a_q_high;
    part_ii_low_reg  <= b_i_reg * a_i_low;
    part_qq_low_reg  <= b_q_reg * a_q_low;
    part_iq_low_reg  <= b_q_reg * a_i_low;
    part_qi_low_reg  <= b_i_reg * a_q_low;
    cross_ii_reg     <= join_parts(part_ii_high_reg, part_ii_low_reg);
    cross_qq_reg     <= join_parts(part_qq_high_reg, part_qq_low_reg);
    cross_iq_reg     <= join_parts(part_iq_high_reg, part_iq_low_reg);
    cross_qi_reg     <= join_parts(part_qi_high_reg, part_qi_low_reg);
  end

  reg signed [SUM_W-1:0] sum_i_reg;
  reg signed [SUM_W-1:0] sum_q_reg;

  wire signed [SUM_W-1:0] cross_i = {{(SUM_W - CROSS_W) {cross_ii_reg[CROSS_W-1]}}, cross_ii_reg} +
      {{(SUM_W - CROSS_W) {cross_qq_reg[CROSS_W-1]}}, cross_qq_reg};
  wire signed [SUM_W-1:0] cross_q = {{(SUM_W - CROSS_W) {cross_iq_reg[CROSS_W-1]}}, cross_iq_reg} -
      {{(SUM_W - CROSS_W) {cross_qi_reg[CROSS_W-1]}}, cross_qi_reg};
  wire sum_fits = (sum_i_reg <= CORDIC_MAX) && (sum_i_reg >= CORDIC_MIN) &&
      (sum_q_reg <= CORDIC_MAX) && (sum_q_reg >= CORDIC_MIN);

  always @(posedge clk) begin
    if (state_reg == ST_NORM_HALF) begin
      sum_i_reg <= {SUM_W{1'b0}};
      sum_q_reg <= {SUM_W{1'b0}};
    end else if (cross_valid_reg) begin
      sum_i_reg <= sum_i_reg + cross_i;
      sum_q_reg <= sum_q_reg + cross_q;
    end else if ((state_reg == ST_NORM_SUM) && !sum_fits) begin
      sum_i_reg <= sum_i_reg >>> 1;
      sum_q_reg <= sum_q_reg >>> 1;
    end
  end

  // angle of the phase advance
  reg cordic_start_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cordic_start_reg <= 1'b0;
    end else begin
      cordic_start_reg <= (state_reg == ST_NORM_SUM) && (count_reg == SUM_CYCLES - 5'd1);
    end
  end

  wire [ANGLE_W-1:0] angle;

  // one request at a time, so the id is not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] unused_id;
  /* verilator lint_on UNUSEDSIGNAL */

  mqr_trk_cordic #(
      .ID_W(2)
  ) u_cordic (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cordic_start_reg),
      .s_x    (sum_i_reg[23:0]),
      .s_y    (sum_q_reg[23:0]),
      .s_id   (2'd0),
      .m_valid(angle_valid),
      .m_angle(angle),
      .m_id   (unused_id)
  );

  // estimate in eighths of a subcarrier
  wire signed [ANGLE_W:0] angle_round = $signed({angle[ANGLE_W-1], angle}) + EST_ROUND;
  wire signed [ANGLE_W-12:0] steps = angle_round[ANGLE_W:12];

  reg [EST_W-1:0] estimate_reg;
  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      estimate_reg <= {EST_W{1'b0}};
      done_reg     <= 1'b0;
    end else begin
      done_reg <= (state_reg == ST_ANGLE) && angle_valid;
      if ((state_reg == ST_ANGLE) && angle_valid) begin
        if (steps > EST_MAX) begin
          estimate_reg <= EST_MAX[EST_W-1:0];
        end else if (steps < EST_MIN) begin
          estimate_reg <= EST_MIN[EST_W-1:0];
        end else begin
          estimate_reg <= steps[EST_W-1:0];
        end
      end
    end
  end

  assign done = done_reg;
  assign estimate = estimate_reg;
  assign bin_shift = bin_shift_reg;

endmodule
