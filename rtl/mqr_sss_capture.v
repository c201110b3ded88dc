`include "mqr_defs.vh"

module mqr_sss_capture #(
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire                   arm,
    input wire [           17:0] arm_time,
    input wire [`MQR_FHYP_W-1:0] arm_fhyp,
    input wire                   tdd,

    input wire                     s_srch_valid,
    input wire [   `MQR_ANT_W-1:0] s_srch_ant,
    input wire [`MQR_SAMPLE_W-1:0] s_srch_data,
    input wire [ `MQR_COUNT_W-1:0] s_srch_time,

    output wire                   done,
    output wire [`MQR_TIME_W-1:0] capture_time,

    input  wire                     rd_en,
    input  wire [             10:0] rd_addr,
    output wire [`MQR_SAMPLE_W-1:0] rd_data
);

  localparam integer TIME_W = 18;
  localparam integer INDEX_W = 14;
  localparam integer IQ_W = `MQR_IQ_W;
  localparam integer PROD_W = 2 * IQ_W;
  localparam integer ROUND_W = PROD_W + 2;
  localparam integer ROT_SHIFT = 14;
  localparam integer ADDR_W = 11;
  localparam integer DEPTH = 2048;
  localparam integer LAST_ANT_INDEX = NUM_ANTENNAS - 1;
  localparam [`MQR_TIME_W-1:0] HALF_FRAME_TS = 19'd153600;
  localparam [TIME_W-1:0] HALF_FRAME = 18'd153600;
  localparam [TIME_W-1:0] SSS_LEAD_FDD = 18'd2560;
  localparam [TIME_W-1:0] SSS_LEAD_TDD = 18'd7680;
  localparam [INDEX_W-1:0] INDEXES = 14'd9600;
  localparam [INDEX_W-1:0] SSS_LEN_FDD = 14'd151;
  localparam [INDEX_W-1:0] SSS_LEN_TDD = 14'd196;
  localparam [INDEX_W-1:0] PSS_LEN = 14'd128;
  localparam [INDEX_W-1:0] PSS_LAST = 14'd127;
  localparam [`MQR_ANT_W-1:0] LAST_ANT = LAST_ANT_INDEX[`MQR_ANT_W-1:0];
  localparam signed [ROUND_W-1:0] ROUND_HALF = 1 <<< (ROT_SHIFT - 1);
  localparam signed [ROUND_W-ROT_SHIFT-1:0] IQ_MAX = 32767;
  localparam signed [ROUND_W-ROT_SHIFT-1:0] IQ_MIN = -32768;
  localparam [IQ_W-1:0] ROT_ONE = 16'd16384;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ARMED = 2'd1;
  localparam [1:0] ST_CAPTURE = 2'd2;
  localparam [1:0] ST_FLUSH = 2'd3;

  // window setup
  reg [1:0] state_reg;
  reg [INDEX_W-1:0] sss_index_reg;
  reg [INDEX_W-1:0] pss_index_reg;
  reg [INDEX_W-1:0] sss_len_reg;
  reg [`MQR_FHYP_W-1:0] fhyp_reg;

  wire [TIME_W-1:0] lead = tdd ? SSS_LEAD_TDD : SSS_LEAD_FDD;
  // only the sample index of the window start is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TIME_W-1:0] sss_time = (arm_time >= lead) ? arm_time - lead : arm_time + HALF_FRAME - lead;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (arm) begin
      sss_index_reg <= sss_time[TIME_W-1:4];
      pss_index_reg <= arm_time[TIME_W-1:4];
      sss_len_reg   <= tdd ? SSS_LEN_TDD : SSS_LEN_FDD;
      fhyp_reg      <= arm_fhyp;
    end
  end

  // beat register
  reg                     b0_valid_reg;
  reg [   `MQR_ANT_W-1:0] b0_ant_reg;
  reg [`MQR_SAMPLE_W-1:0] b0_data_reg;
  reg [  `MQR_TIME_W-1:0] b0_time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b0_valid_reg <= 1'b0;
    end else begin
      b0_valid_reg <= s_srch_valid;
    end
    b0_ant_reg  <= s_srch_ant;
    b0_data_reg <= s_srch_data;
    b0_time_reg <= s_srch_time[`MQR_TIME_W-1:0];
  end

  // the frame count is not needed, windows repeat every half-frame
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MQR_COUNT_W-1:`MQR_TIME_W] unused_frame_count = s_srch_time[`MQR_COUNT_W-1:`MQR_TIME_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // timing index
  // the index drops the phase of the sample inside its 16 Ts
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TIME_W-1:0] b0_half_time = (b0_time_reg >= HALF_FRAME_TS) ?
      b0_time_reg[TIME_W-1:0] - HALF_FRAME : b0_time_reg[TIME_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  reg b1_valid_reg;
  reg [`MQR_ANT_W-1:0] b1_ant_reg;
  reg [`MQR_SAMPLE_W-1:0] b1_data_reg;
  reg [`MQR_TIME_W-1:0] b1_time_reg;
  reg [INDEX_W-1:0] b1_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b1_valid_reg <= 1'b0;
    end else begin
      b1_valid_reg <= b0_valid_reg;
    end
    b1_ant_reg   <= b0_ant_reg;
    b1_data_reg  <= b0_data_reg;
    b1_time_reg  <= b0_time_reg;
    b1_index_reg <= b0_half_time[TIME_W-1:4];
  end

  // offsets into the regions
  wire [INDEX_W-1:0] sss_diff = b1_index_reg - sss_index_reg;
  wire [INDEX_W-1:0] pss_diff = b1_index_reg - pss_index_reg;
  wire [INDEX_W-1:0] sss_offset = (b1_index_reg >= sss_index_reg) ? sss_diff : sss_diff + INDEXES;
  wire [INDEX_W-1:0] pss_offset = (b1_index_reg >= pss_index_reg) ? pss_diff : pss_diff + INDEXES;

  reg b2_valid_reg;
  reg [`MQR_ANT_W-1:0] b2_ant_reg;
  reg [`MQR_SAMPLE_W-1:0] b2_data_reg;
  reg [`MQR_TIME_W-1:0] b2_time_reg;
  reg [INDEX_W-1:0] b2_sss_offset_reg;
  reg [INDEX_W-1:0] b2_pss_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b2_valid_reg <= 1'b0;
    end else begin
      b2_valid_reg <= b1_valid_reg;
    end
    b2_ant_reg        <= b1_ant_reg;
    b2_data_reg       <= b1_data_reg;
    b2_time_reg       <= b1_time_reg;
    b2_sss_offset_reg <= sss_offset;
    b2_pss_offset_reg <= pss_offset;
  end

  // capture decision
  wire in_sss = b2_sss_offset_reg < sss_len_reg;
  wire in_pss = b2_pss_offset_reg < PSS_LEN;
  wire opens = (state_reg == ST_ARMED) && b2_valid_reg && (b2_ant_reg == {`MQR_ANT_W{1'b0}}) &&
      (b2_sss_offset_reg == {INDEX_W{1'b0}});
  wire capturing = opens || (state_reg == ST_CAPTURE);
  wire take = capturing && b2_valid_reg && (in_sss || in_pss);
  wire closes = (state_reg == ST_CAPTURE) && b2_valid_reg && (b2_ant_reg == LAST_ANT) &&
      (b2_pss_offset_reg == PSS_LAST);
  wire [7:0] offset = in_sss ? b2_sss_offset_reg[7:0] : b2_pss_offset_reg[7:0];

  reg [`MQR_TIME_W-1:0] capture_time_reg;
  reg [2:0] flush_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg <= ST_IDLE;
      flush_reg <= 3'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (arm) begin
            state_reg <= ST_ARMED;
          end
        end
        ST_ARMED: begin
          if (opens) begin
            state_reg <= ST_CAPTURE;
          end
        end
        ST_CAPTURE: begin
          if (closes) begin
            state_reg <= ST_FLUSH;
            flush_reg <= 3'd5;
          end
        end
        default: begin
          flush_reg <= flush_reg - 3'd1;
          if (flush_reg == 3'd0) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (capturing && b2_valid_reg && (b2_ant_reg == {`MQR_ANT_W{1'b0}}) &&
        (b2_pss_offset_reg == {INDEX_W{1'b0}})) begin
      capture_time_reg <= b2_time_reg;
    end
  end

  // rotation
  wire [`MQR_SAMPLE_W-1:0] rotation;

  mqr_sss_rotation u_rotation (
      .clk (clk),
      .en  (take),
      .addr(offset),
      .data(rotation)
  );

  reg                     b3_valid_reg;
  reg [       ADDR_W-1:0] b3_addr_reg;
  reg [`MQR_SAMPLE_W-1:0] b3_data_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      b3_valid_reg <= 1'b0;
    end else begin
      b3_valid_reg <= take;
    end
    b3_addr_reg <= {b2_ant_reg, in_pss && !in_sss, offset};
    b3_data_reg <= b2_data_reg;
  end

  wire signed [IQ_W-1:0] x_i = b3_data_reg[IQ_W-1:0];
  wire signed [IQ_W-1:0] x_q = b3_data_reg[`MQR_SAMPLE_W-1:IQ_W];
  reg signed  [IQ_W-1:0] r_i;
  reg signed  [IQ_W-1:0] r_q;

  always @(*) begin
    case (fhyp_reg)
      2'd0: begin
        r_i = rotation[IQ_W-1:0];
        r_q = -rotation[`MQR_SAMPLE_W-1:IQ_W];
      end
      2'd2: begin
        r_i = rotation[IQ_W-1:0];
        r_q = rotation[`MQR_SAMPLE_W-1:IQ_W];
      end
      default: begin
        r_i = ROT_ONE;
        r_q = {IQ_W{1'b0}};
      end
    endcase
  end

  // the hypothesis select and the conjugate do not fit ahead of the
  // multipliers, so the operands are registered
  reg                     op_valid_reg;
  reg        [ADDR_W-1:0] op_addr_reg;
  reg signed [  IQ_W-1:0] op_x_i_reg;
  reg signed [  IQ_W-1:0] op_x_q_reg;
  reg signed [  IQ_W-1:0] op_r_i_reg;
  reg signed [  IQ_W-1:0] op_r_q_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= b3_valid_reg;
    end
    op_addr_reg <= b3_addr_reg;
    op_x_i_reg  <= x_i;
    op_x_q_reg  <= x_q;
    op_r_i_reg  <= r_i;
    op_r_q_reg  <= r_q;
  end

  // products
  reg                     b4_valid_reg;
  reg        [ADDR_W-1:0] b4_addr_reg;
  reg signed [PROD_W-1:0] prod_ii_reg;
  reg signed [PROD_W-1:0] prod_qq_reg;
  reg signed [PROD_W-1:0] prod_iq_reg;
  reg signed [PROD_W-1:0] prod_qi_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      b4_valid_reg <= 1'b0;
    end else begin
      b4_valid_reg <= op_valid_reg;
    end
    b4_addr_reg <= op_addr_reg;
    prod_ii_reg <= op_x_i_reg * op_r_i_reg;
    prod_qq_reg <= op_x_q_reg * op_r_q_reg;
    prod_iq_reg <= op_x_i_reg * op_r_q_reg;
    prod_qi_reg <= op_x_q_reg * op_r_i_reg;
  end

  // round
  reg                      b5_valid_reg;
  reg        [ ADDR_W-1:0] b5_addr_reg;
  // the rounded-off bits are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [ROUND_W-1:0] sum_i_reg;
  reg signed [ROUND_W-1:0] sum_q_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      b5_valid_reg <= 1'b0;
    end else begin
      b5_valid_reg <= b4_valid_reg;
    end
    b5_addr_reg <= b4_addr_reg;
    sum_i_reg <= {{2{prod_ii_reg[PROD_W-1]}}, prod_ii_reg} - {{2{prod_qq_reg[PROD_W-1]}}, prod_qq_reg} +
        ROUND_HALF;
    sum_q_reg <= {{2{prod_iq_reg[PROD_W-1]}}, prod_iq_reg} + {{2{prod_qi_reg[PROD_W-1]}}, prod_qi_reg} +
        ROUND_HALF;
  end

  // clamp and write
  wire signed [ROUND_W-ROT_SHIFT-1:0] shifted_i = sum_i_reg[ROUND_W-1:ROT_SHIFT];
  wire signed [ROUND_W-ROT_SHIFT-1:0] shifted_q = sum_q_reg[ROUND_W-1:ROT_SHIFT];
  wire [IQ_W-1:0] clamped_i = (shifted_i > IQ_MAX) ? IQ_MAX[IQ_W-1:0] :
      (shifted_i < IQ_MIN) ? IQ_MIN[IQ_W-1:0] : shifted_i[IQ_W-1:0];
  wire [IQ_W-1:0] clamped_q = (shifted_q > IQ_MAX) ? IQ_MAX[IQ_W-1:0] :
      (shifted_q < IQ_MIN) ? IQ_MIN[IQ_W-1:0] : shifted_q[IQ_W-1:0];

  reg b6_valid_reg;
  reg [ADDR_W-1:0] b6_addr_reg;
  reg [`MQR_SAMPLE_W-1:0] b6_data_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      b6_valid_reg <= 1'b0;
    end else begin
      b6_valid_reg <= b5_valid_reg;
    end
    b6_addr_reg <= b5_addr_reg;
    b6_data_reg <= {clamped_q, clamped_i};
  end

  mqr_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(`MQR_SAMPLE_W)
  ) u_capture_ram (
      .clk  (clk),
      .en   (b6_valid_reg || rd_en),
      .we   (b6_valid_reg),
      .addr (b6_valid_reg ? b6_addr_reg : rd_addr),
      .wdata(b6_data_reg),
      .rdata(rd_data)
  );

  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= (state_reg == ST_FLUSH) && (flush_reg == 3'd0);
    end
  end

  assign done = done_reg;
  assign capture_time = capture_time_reg;

endmodule
