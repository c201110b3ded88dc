`include "mqr_defs.vh"

module mqr_pss_corr (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     shift_en,
    input  wire [`MQR_SAMPLE_W-1:0] shift_data,
    input  wire [              3:0] tap_sel,
    input  wire [            127:0] coef,
    input  wire                     acc_en,
    input  wire                     acc_first,
    input  wire                     tree_load,
    output wire [             17:0] corr_i,
    output wire [             17:0] corr_q
);

  localparam integer LANES = 8;
  localparam integer TAPS = 128;
  localparam integer COEF_W = 8;
  localparam integer PROD_W = `MQR_IQ_W + COEF_W;
  localparam integer TERM_W = PROD_W + 1;
  localparam integer LANE_W = TERM_W + 4;
  localparam integer SUM_W = 32;
  localparam integer CORR_W = 18;
  localparam integer CORR_SHIFT = 11;
  localparam signed [SUM_W-1:0] CORR_MAX = 131071;
  localparam signed [SUM_W-1:0] CORR_MIN = -131071;

  // delay line, tap 127 is the newest sample
  reg [`MQR_SAMPLE_W-1:0] delay_reg[0:TAPS-1];

  integer t;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 0; t < TAPS; t = t + 1) begin
        delay_reg[t] <= {`MQR_SAMPLE_W{1'b0}};
      end
    end else if (shift_en) begin
      for (t = 0; t < TAPS - 1; t = t + 1) begin
        delay_reg[t] <= delay_reg[t+1];
      end
      delay_reg[TAPS-1] <= shift_data;
    end
  end

  wire [SUM_W*LANES-1:0] lane_i_flat;
  wire [SUM_W*LANES-1:0] lane_q_flat;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg signed [`MQR_IQ_W-1:0] x_i_reg;
      reg signed [`MQR_IQ_W-1:0] x_q_reg;
      reg signed [PROD_W-1:0] prod_ii_reg;
      reg signed [PROD_W-1:0] prod_qq_reg;
      reg signed [PROD_W-1:0] prod_iq_reg;
      reg signed [PROD_W-1:0] prod_qi_reg;
      reg signed [TERM_W-1:0] term_i_reg;
      reg signed [TERM_W-1:0] term_q_reg;
      reg signed [LANE_W-1:0] acc_i_reg;
      reg signed [LANE_W-1:0] acc_q_reg;

      localparam [2:0] LANE_ID = lane;
      wire [`MQR_SAMPLE_W-1:0] tap = delay_reg[{LANE_ID, tap_sel}];
      wire signed [COEF_W-1:0] coef_i = coef[lane*2*COEF_W+:COEF_W];
      wire signed [COEF_W-1:0] coef_q = coef[lane*2*COEF_W+COEF_W+:COEF_W];

      // tap select
      always @(posedge clk) begin
        x_i_reg <= tap[`MQR_IQ_W-1:0];
        x_q_reg <= tap[`MQR_SAMPLE_W-1:`MQR_IQ_W];
      end

      // products
      always @(posedge clk) begin
        prod_ii_reg <= x_i_reg * coef_i;
        prod_qq_reg <= x_q_reg * coef_q;
        prod_iq_reg <= x_i_reg * coef_q;
        prod_qi_reg <= x_q_reg * coef_i;
      end

      always @(posedge clk) begin
        term_i_reg <= prod_ii_reg - prod_qq_reg;
        term_q_reg <= prod_iq_reg + prod_qi_reg;
      end

      // lane accumulate
      always @(posedge clk) begin
        if (acc_en) begin
          if (acc_first) begin
            acc_i_reg <= {{(LANE_W - TERM_W) {term_i_reg[TERM_W-1]}}, term_i_reg};
            acc_q_reg <= {{(LANE_W - TERM_W) {term_q_reg[TERM_W-1]}}, term_q_reg};
          end else begin
            acc_i_reg <= acc_i_reg + {{(LANE_W - TERM_W) {term_i_reg[TERM_W-1]}}, term_i_reg};
            acc_q_reg <= acc_q_reg + {{(LANE_W - TERM_W) {term_q_reg[TERM_W-1]}}, term_q_reg};
          end
        end
      end

      assign lane_i_flat[lane*SUM_W+:SUM_W] = {{(SUM_W - LANE_W) {acc_i_reg[LANE_W-1]}}, acc_i_reg};
      assign lane_q_flat[lane*SUM_W+:SUM_W] = {{(SUM_W - LANE_W) {acc_q_reg[LANE_W-1]}}, acc_q_reg};
    end
  endgenerate

  // lane sum tree
  reg signed [SUM_W-1:0] sum4_i_reg[0:3];
  reg signed [SUM_W-1:0] sum4_q_reg[0:3];
  reg signed [SUM_W-1:0] sum2_i_reg[0:1];
  reg signed [SUM_W-1:0] sum2_q_reg[0:1];
  reg signed [SUM_W-1:0] sum_i_reg;
  reg signed [SUM_W-1:0] sum_q_reg;

  integer p;
  always @(posedge clk) begin
    if (tree_load) begin
      for (p = 0; p < 4; p = p + 1) begin
        sum4_i_reg[p] <= lane_i_flat[2*p*SUM_W+:SUM_W] + lane_i_flat[(2*p+1)*SUM_W+:SUM_W];
        sum4_q_reg[p] <= lane_q_flat[2*p*SUM_W+:SUM_W] + lane_q_flat[(2*p+1)*SUM_W+:SUM_W];
      end
    end
    for (p = 0; p < 2; p = p + 1) begin
      sum2_i_reg[p] <= sum4_i_reg[2*p] + sum4_i_reg[2*p+1];
      sum2_q_reg[p] <= sum4_q_reg[2*p] + sum4_q_reg[2*p+1];
    end
    sum_i_reg <= sum2_i_reg[0] + sum2_i_reg[1];
    sum_q_reg <= sum2_q_reg[0] + sum2_q_reg[1];
  end

  // scale and clamp
  wire signed [ SUM_W-1:0] shifted_i = sum_i_reg >>> CORR_SHIFT;
  wire signed [ SUM_W-1:0] shifted_q = sum_q_reg >>> CORR_SHIFT;

  reg signed  [CORR_W-1:0] corr_i_reg;
  reg signed  [CORR_W-1:0] corr_q_reg;

  always @(posedge clk) begin
    if (shifted_i > CORR_MAX) begin
      corr_i_reg <= CORR_MAX[CORR_W-1:0];
    end else if (shifted_i < CORR_MIN) begin
      corr_i_reg <= CORR_MIN[CORR_W-1:0];
    end else begin
      corr_i_reg <= shifted_i[CORR_W-1:0];
    end
    if (shifted_q > CORR_MAX) begin
      corr_q_reg <= CORR_MAX[CORR_W-1:0];
    end else if (shifted_q < CORR_MIN) begin
      corr_q_reg <= CORR_MIN[CORR_W-1:0];
    end else begin
      corr_q_reg <= shifted_q[CORR_W-1:0];
    end
  end

  assign corr_i = corr_i_reg;
  assign corr_q = corr_q_reg;

endmodule
