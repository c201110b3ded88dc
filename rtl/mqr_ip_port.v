`include "mqr_defs.vh"

module mqr_ip_port #(
    parameter integer WEIGHT_W = 28
) (
    input wire clk,

    input wire two_taps,
    input wire signed [WEIGHT_W-1:0] tap0_a0,
    input wire signed [WEIGHT_W-1:0] tap0_a1,
    input wire signed [WEIGHT_W-1:0] tap1_a0,
    input wire signed [WEIGHT_W-1:0] tap1_a1,
    input wire [`MQR_EST_RE_W-1:0] tap0_h0,
    input wire [`MQR_EST_RE_W-1:0] tap0_h1,
    input wire [`MQR_EST_RE_W-1:0] tap1_h0,
    input wire [`MQR_EST_RE_W-1:0] tap1_h1,
    input wire [`MQR_EXP_W-1:0] tap0_exp,
    input wire [`MQR_EXP_W-1:0] tap1_exp,

    output wire [`MQR_EXP_W-1:0] port_exp,
    output wire [2*(`MQR_EST_W+WEIGHT_W+2)-1:0] v
);

  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer TAP_W = `MQR_EST_W + WEIGHT_W + 1;
  localparam integer SUM_W = TAP_W + 1;
  localparam integer SHIFT_W = 6;
  // the low part is summed behind the alignment shifter, the rest in the next
  // cycle
  localparam integer LOW_W = 16;
  localparam integer HIGH_W = TAP_W - LOW_W;

  wire [2*TAP_W-1:0] tap0_v;
  wire [2*TAP_W-1:0] tap1_v;

  mqr_ip_mac #(
      .WEIGHT_W(WEIGHT_W)
  ) u_tap0 (
      .clk(clk),
      .a0 (tap0_a0),
      .a1 (tap0_a1),
      .h0 (tap0_h0),
      .h1 (tap0_h1),
      .v  (tap0_v)
  );

  mqr_ip_mac #(
      .WEIGHT_W(WEIGHT_W)
  ) u_tap1 (
      .clk(clk),
      .a0 (tap1_a0),
      .a1 (tap1_a1),
      .h0 (tap1_h0),
      .h1 (tap1_h1),
      .v  (tap1_v)
  );

  // exponent of the port, and the shift of each tap to it
  wire signed [EXP_W-1:0] exp0 = tap0_exp;
  wire signed [EXP_W-1:0] exp1 = tap1_exp;
  wire later_larger = two_taps && (exp1 > exp0);
  wire signed [EXP_W-1:0] exp_max = later_larger ? exp1 : exp0;
  wire [SHIFT_W-1:0] shift0 = later_larger ? exp1 - exp0 : {SHIFT_W{1'b0}};
  wire [SHIFT_W-1:0] shift1 = (two_taps && !later_larger) ? exp0 - exp1 : {SHIFT_W{1'b0}};

  assign port_exp = exp_max;

  // shifts wait for the tap sums, three cycles behind
  reg [SHIFT_W-1:0] shift0_reg;
  reg [SHIFT_W-1:0] shift1_reg;
  reg [SHIFT_W-1:0] shift0_d1_reg;
  reg [SHIFT_W-1:0] shift1_d1_reg;
  reg [SHIFT_W-1:0] shift0_d_reg;
  reg [SHIFT_W-1:0] shift1_d_reg;

  always @(posedge clk) begin
    shift0_reg    <= shift0;
    shift1_reg    <= shift1;
    shift0_d1_reg <= shift0_reg;
    shift1_d1_reg <= shift1_reg;
    shift0_d_reg  <= shift0_d1_reg;
    shift1_d_reg  <= shift1_d1_reg;
  end

  // a shift past the width leaves the sign
  wire signed [TAP_W-1:0] tap0_i = tap0_v[0+:TAP_W];
  wire signed [TAP_W-1:0] tap0_q = tap0_v[TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] tap1_i = tap1_v[0+:TAP_W];
  wire signed [TAP_W-1:0] tap1_q = tap1_v[TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] aligned0_i = tap0_i >>> shift0_d_reg;
  wire signed [TAP_W-1:0] aligned0_q = tap0_q >>> shift0_d_reg;
  wire signed [TAP_W-1:0] aligned1_i = tap1_i >>> shift1_d_reg;
  wire signed [TAP_W-1:0] aligned1_q = tap1_q >>> shift1_d_reg;

  // the sum of the aligned taps is split over two cycles, the low half in the
  // cycle of the shift, because synthesis builds the add as a ripple chain
  reg [LOW_W:0] low_i_reg;
  reg [LOW_W:0] low_q_reg;
  reg signed [HIGH_W-1:0] high0_i_reg;
  reg signed [HIGH_W-1:0] high0_q_reg;
  reg signed [HIGH_W-1:0] high1_i_reg;
  reg signed [HIGH_W-1:0] high1_q_reg;

  always @(posedge clk) begin
    low_i_reg   <= {1'b0, aligned0_i[LOW_W-1:0]} + {1'b0, aligned1_i[LOW_W-1:0]};
    low_q_reg   <= {1'b0, aligned0_q[LOW_W-1:0]} + {1'b0, aligned1_q[LOW_W-1:0]};
    high0_i_reg <= aligned0_i[TAP_W-1:LOW_W];
    high0_q_reg <= aligned0_q[TAP_W-1:LOW_W];
    high1_i_reg <= aligned1_i[TAP_W-1:LOW_W];
    high1_q_reg <= aligned1_q[TAP_W-1:LOW_W];
  end

  wire signed [HIGH_W:0] carry_i = $signed({{HIGH_W{1'b0}}, low_i_reg[LOW_W]});
  wire signed [HIGH_W:0] carry_q = $signed({{HIGH_W{1'b0}}, low_q_reg[LOW_W]});
  wire signed [HIGH_W:0] high_i = high0_i_reg + high1_i_reg + carry_i;
  wire signed [HIGH_W:0] high_q = high0_q_reg + high1_q_reg + carry_q;

  reg [SUM_W-1:0] v_i_reg;
  reg [SUM_W-1:0] v_q_reg;

  always @(posedge clk) begin
    v_i_reg <= {high_i, low_i_reg[LOW_W-1:0]};
    v_q_reg <= {high_q, low_q_reg[LOW_W-1:0]};
  end

  assign v = {v_q_reg, v_i_reg};

endmodule
