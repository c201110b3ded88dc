`include "mqr_defs.vh"

module mqr_trk_cpcorr #(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4,
    parameter integer SUM_W = 48
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CARRIERS-1:0] clear,

    input wire                     s_valid,
    input wire [  `MQR_LANE_W-1:0] s_lane,
    input wire [`MQR_SAMPLE_W-1:0] s_data,
    input wire                     s_store,
    input wire                     s_tail,
    input wire [              6:0] s_index,
    input wire                     s_freeze,

    output wire [      NUM_CARRIERS-1:0] done,
    output wire [NUM_CARRIERS*SUM_W-1:0] sum_i,
    output wire [NUM_CARRIERS*SUM_W-1:0] sum_q
);

  localparam integer LANES = NUM_CARRIERS * NUM_ANTENNAS;
  localparam integer LANE_BITS = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer ANT_BITS = $clog2(NUM_ANTENNAS);
  localparam integer DEPTH = LANES * 128;
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer IQ_W = `MQR_IQ_W;
  localparam integer PROD_W = 2 * IQ_W;

  wire [ADDR_W-1:0] address = {s_lane[LANE_BITS-1:0], s_index};
  wire [`MQR_SAMPLE_W-1:0] stored;

  mqr_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(`MQR_SAMPLE_W)
  ) u_store (
      .clk    (clk),
      .wr_en  (s_valid && s_store),
      .wr_addr(address),
      .wr_data(s_data),
      .rd_en  (s_valid && s_tail),
      .rd_addr(address),
      .rd_data(stored)
  );

  // stage 1: stored sample back
  reg                     tail1_reg;
  reg                     freeze1_reg;
  reg [  `MQR_LANE_W-1:0] lane1_reg;
  reg [`MQR_SAMPLE_W-1:0] data1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail1_reg   <= 1'b0;
      freeze1_reg <= 1'b0;
    end else begin
      tail1_reg   <= s_valid && s_tail;
      freeze1_reg <= s_valid && s_freeze;
    end
  end

  always @(posedge clk) begin
    lane1_reg <= s_lane;
    data1_reg <= s_data;
  end

  // stage 2: products, y times conj(s)
  wire signed [       IQ_W-1:0] y_i = data1_reg[0+:IQ_W];
  wire signed [       IQ_W-1:0] y_q = data1_reg[IQ_W+:IQ_W];
  wire signed [       IQ_W-1:0] s_i = stored[0+:IQ_W];
  wire signed [       IQ_W-1:0] s_q = stored[IQ_W+:IQ_W];

  reg                           tail2_reg;
  reg                           freeze2_reg;
  reg         [`MQR_LANE_W-1:0] lane2_reg;
  reg signed  [     PROD_W-1:0] ii2_reg;
  reg signed  [     PROD_W-1:0] qq2_reg;
  reg signed  [     PROD_W-1:0] qi2_reg;
  reg signed  [     PROD_W-1:0] iq2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail2_reg   <= 1'b0;
      freeze2_reg <= 1'b0;
    end else begin
      tail2_reg   <= tail1_reg;
      freeze2_reg <= freeze1_reg;
    end
  end

  always @(posedge clk) begin
    lane2_reg <= lane1_reg;
    ii2_reg   <= y_i * s_i;
    qq2_reg   <= y_q * s_q;
    qi2_reg   <= y_q * s_i;
    iq2_reg   <= y_i * s_q;
  end

  // stage 3: complex product
  reg                          tail3_reg;
  reg                          freeze3_reg;
  reg        [`MQR_LANE_W-1:0] lane3_reg;
  reg signed [       PROD_W:0] re3_reg;
  reg signed [       PROD_W:0] im3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail3_reg   <= 1'b0;
      freeze3_reg <= 1'b0;
    end else begin
      tail3_reg   <= tail2_reg;
      freeze3_reg <= freeze2_reg;
    end
  end

  always @(posedge clk) begin
    lane3_reg <= lane2_reg;
    re3_reg   <= {ii2_reg[PROD_W-1], ii2_reg} + {qq2_reg[PROD_W-1], qq2_reg};
    im3_reg   <= {qi2_reg[PROD_W-1], qi2_reg} - {iq2_reg[PROD_W-1], iq2_reg};
  end

  // stage 4: accumulate per carrier
  // the carry of the lower part is added to the upper part one cycle later,
  // which keeps the wide add off one cycle; done follows one cycle later too
  localparam integer LOW_W = PROD_W + 1;
  localparam integer HIGH_W = SUM_W - LOW_W;

  wire [`MQR_LANE_W-1:0] lane3_carrier = lane3_reg >> ANT_BITS;

  reg        [ LOW_W-1:0] acc_i_low_reg [0:NUM_CARRIERS-1];
  reg        [ LOW_W-1:0] acc_q_low_reg [0:NUM_CARRIERS-1];
  reg signed [HIGH_W-1:0] acc_i_high_reg[0:NUM_CARRIERS-1];
  reg signed [HIGH_W-1:0] acc_q_high_reg[0:NUM_CARRIERS-1];
  reg        [       1:0] step_i_reg    [0:NUM_CARRIERS-1];
  reg        [       1:0] step_q_reg    [0:NUM_CARRIERS-1];
  reg [NUM_CARRIERS-1:0] freeze4_reg;
  reg [NUM_CARRIERS-1:0] done_reg;

  genvar carrier;
  generate
    for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin : g_carrier
      wire mine = (lane3_carrier == carrier);
      wire add = tail3_reg && mine;

      // lower part with its carry out, and the sign of the addend
      wire [LOW_W:0] low_i_sum = {1'b0, acc_i_low_reg[carrier]} + {1'b0, re3_reg};
      wire [LOW_W:0] low_q_sum = {1'b0, acc_q_low_reg[carrier]} + {1'b0, im3_reg};

      // upper part step: carry minus the sign extension, -1, 0 or +1
      wire [1:0] step_i_next = (low_i_sum[LOW_W] ^ re3_reg[PROD_W]) ? {re3_reg[PROD_W], 1'b1} : 2'b00;
      wire [1:0] step_q_next = (low_q_sum[LOW_W] ^ im3_reg[PROD_W]) ? {im3_reg[PROD_W], 1'b1} : 2'b00;
      wire signed [HIGH_W-1:0] step_i = {{(HIGH_W - 1) {step_i_reg[carrier][1]}}, step_i_reg[carrier][0]};
      wire signed [HIGH_W-1:0] step_q = {{(HIGH_W - 1) {step_q_reg[carrier][1]}}, step_q_reg[carrier][0]};

      always @(posedge clk) begin
        if (!rst_n || clear[carrier]) begin
          acc_i_low_reg[carrier]  <= {LOW_W{1'b0}};
          acc_q_low_reg[carrier]  <= {LOW_W{1'b0}};
          acc_i_high_reg[carrier] <= {HIGH_W{1'b0}};
          acc_q_high_reg[carrier] <= {HIGH_W{1'b0}};
          step_i_reg[carrier]     <= 2'b00;
          step_q_reg[carrier]     <= 2'b00;
          freeze4_reg[carrier]    <= 1'b0;
          done_reg[carrier]       <= 1'b0;
        end else begin
          freeze4_reg[carrier] <= freeze3_reg && mine;
          done_reg[carrier]    <= freeze4_reg[carrier];
          if (add) begin
            acc_i_low_reg[carrier] <= low_i_sum[LOW_W-1:0];
            acc_q_low_reg[carrier] <= low_q_sum[LOW_W-1:0];
          end
          step_i_reg[carrier] <= add ? step_i_next : 2'b00;
          step_q_reg[carrier] <= add ? step_q_next : 2'b00;
          acc_i_high_reg[carrier] <= acc_i_high_reg[carrier] + step_i;
          acc_q_high_reg[carrier] <= acc_q_high_reg[carrier] + step_q;
        end
      end

      assign sum_i[carrier*SUM_W+:SUM_W] = {acc_i_high_reg[carrier], acc_i_low_reg[carrier]};
      assign sum_q[carrier*SUM_W+:SUM_W] = {acc_q_high_reg[carrier], acc_q_low_reg[carrier]};
    end
  endgenerate

  assign done = done_reg;

endmodule
