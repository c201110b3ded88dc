`include "mqr_defs.vh"
`include "mqr_eq_defs.vh"

module mqr_eq_gram_term #(
    parameter integer DIAG = 0,
    parameter integer SWAP = 0,
    parameter integer B_W  = `MQR_EQ_HEFF_W
) (
    input wire clk,
    input wire [`MQR_EQ_HEFF_RE_W-1:0] a,
    input wire [`MQR_EQ_HEFF_RE_W-1:0] b,
    input wire [5:0] shift,
    output wire signed [`MQR_EQ_GRAM_ACC_W-1:0] term_i,
    output wire signed [`MQR_EQ_GRAM_ACC_W-1:0] term_q
);

  localparam integer HEFF_W = `MQR_EQ_HEFF_W;
  localparam integer ACC_W = `MQR_EQ_GRAM_ACC_W;
  localparam integer SUM_W = 2 * HEFF_W + 1;

  // operands registered per term, to keep the fan-out of the heff words low
  reg [`MQR_EQ_HEFF_RE_W-1:0] a_reg;
  reg [`MQR_EQ_HEFF_RE_W-1:0] b_reg;
  reg [5:0] shift_reg;

  always @(posedge clk) begin
    a_reg <= a;
    b_reg <= b;
    shift_reg <= shift;
  end

  wire signed [HEFF_W-1:0] a_i = a_reg[0+:HEFF_W];
  wire signed [HEFF_W-1:0] a_q = a_reg[HEFF_W+:HEFF_W];
  wire signed [B_W-1:0] b_i = b_reg[0+:B_W];
  wire signed [B_W-1:0] b_q = b_reg[HEFF_W+:B_W];

  // conj(a) b over four stages: quarter products, the four real products,
  // their I and Q sums, then the alignment; both factors are split in
  // halves so that no product of the first stage is wider than 14 by 14 bits
  localparam integer SPLIT_A = HEFF_W / 2;
  localparam integer SPLIT_B = B_W / 2;
  localparam integer QUARTER_W = (HEFF_W - SPLIT_A + 1) + (B_W - SPLIT_B + 1);
  localparam integer PROD_W = HEFF_W + B_W;

  function automatic [4*QUARTER_W-1:0] quarters;
    input signed [HEFF_W-1:0] x;
    input signed [B_W-1:0] y;
    reg signed [HEFF_W-SPLIT_A-1:0] x_high;
    reg signed [SPLIT_A:0] x_low;
    reg signed [B_W-SPLIT_B-1:0] y_high;
    reg signed [SPLIT_B:0] y_low;
    reg signed [QUARTER_W-1:0] high_high;
    reg signed [QUARTER_W-1:0] high_low;
    reg signed [QUARTER_W-1:0] low_high;
    reg signed [QUARTER_W-1:0] low_low;
    begin
      x_high = x[HEFF_W-1:SPLIT_A];
      x_low = {1'b0, x[SPLIT_A-1:0]};
      y_high = y[B_W-1:SPLIT_B];
      y_low = {1'b0, y[SPLIT_B-1:0]};
      high_high = x_high * y_high;
      high_low = x_high * y_low;
      low_high = x_low * y_high;
      low_low = x_low * y_low;
      quarters = {high_high, high_low, low_high, low_low};
    end
  endfunction

  function automatic signed [PROD_W-1:0] join_quarters;
    input [4*QUARTER_W-1:0] parts;
    reg signed [QUARTER_W-1:0] high_high;
    reg signed [QUARTER_W-1:0] high_low;
    reg signed [QUARTER_W-1:0] low_high;
    reg signed [QUARTER_W-1:0] low_low;
    begin
      {high_high, high_low, low_high, low_low} = parts;
      join_quarters = ($signed({{(PROD_W - QUARTER_W) {high_high[QUARTER_W-1]}}, high_high}) <<<
          (SPLIT_A + SPLIT_B)) + ($signed({{(PROD_W - QUARTER_W) {high_low[QUARTER_W-1]}}, high_low}) <<<
          SPLIT_A) + ($signed({{(PROD_W - QUARTER_W) {low_high[QUARTER_W-1]}}, low_high}) <<<
          SPLIT_B) + $signed({{(PROD_W - QUARTER_W) {low_low[QUARTER_W-1]}}, low_low});
    end
  endfunction

  reg [4*QUARTER_W-1:0] ii_parts_reg;
  reg [4*QUARTER_W-1:0] qq_parts_reg;
  reg [4*QUARTER_W-1:0] iq_parts_reg;
  reg [4*QUARTER_W-1:0] qi_parts_reg;
  reg [5:0] shift_m1_reg;

  always @(posedge clk) begin
    ii_parts_reg <= quarters(a_i, b_i);
    qq_parts_reg <= quarters(a_q, b_q);
    shift_m1_reg <= shift_reg;
  end

  generate
    if (DIAG != 0) begin : g_diag
      always @(posedge clk) begin
        iq_parts_reg <= {(4 * QUARTER_W) {1'b0}};
        qi_parts_reg <= {(4 * QUARTER_W) {1'b0}};
      end
    end else begin : g_cross
      always @(posedge clk) begin
        iq_parts_reg <= quarters(a_i, b_q);
        qi_parts_reg <= quarters(a_q, b_i);
      end
    end
  endgenerate

  // real products
  reg signed [PROD_W-1:0] ii_reg;
  reg signed [PROD_W-1:0] qq_reg;
  reg signed [PROD_W-1:0] iq_reg;
  reg signed [PROD_W-1:0] qi_reg;
  reg [5:0] shift_m2_reg;

  always @(posedge clk) begin
    ii_reg <= join_quarters(ii_parts_reg);
    qq_reg <= join_quarters(qq_parts_reg);
    iq_reg <= join_quarters(iq_parts_reg);
    qi_reg <= join_quarters(qi_parts_reg);
    shift_m2_reg <= shift_m1_reg;
  end

  // i and q
  reg signed [SUM_W-1:0] sum_i_reg;
  reg signed [SUM_W-1:0] sum_q_reg;
  reg [5:0] shift_m3_reg;
  wire signed [SUM_W-1:0] ii_x = {{(SUM_W - PROD_W) {ii_reg[PROD_W-1]}}, ii_reg};
  wire signed [SUM_W-1:0] qq_x = {{(SUM_W - PROD_W) {qq_reg[PROD_W-1]}}, qq_reg};
  wire signed [SUM_W-1:0] iq_x = {{(SUM_W - PROD_W) {iq_reg[PROD_W-1]}}, iq_reg};
  wire signed [SUM_W-1:0] qi_x = {{(SUM_W - PROD_W) {qi_reg[PROD_W-1]}}, qi_reg};

  localparam integer ADD_W = SUM_W;
  localparam integer ADD_LOW_W = SUM_W / 2;

  `include "mqr_eq_split_add.vh"

  always @(posedge clk) begin
    sum_i_reg <= split_add(ii_x, qq_x, 1'b0);
    sum_q_reg <= (SWAP != 0) ? split_add(qi_x, ~iq_x, 1'b1) : split_add(iq_x, ~qi_x, 1'b1);
    shift_m3_reg <= shift_m2_reg;
  end

  // alignment to the beat exponent
  reg signed [ACC_W-1:0] term_i_reg;
  reg signed [ACC_W-1:0] term_q_reg;

  always @(posedge clk) begin
    term_i_reg <= $signed({{(ACC_W - SUM_W) {sum_i_reg[SUM_W-1]}}, sum_i_reg}) >>> shift_m3_reg;
    term_q_reg <= $signed({{(ACC_W - SUM_W) {sum_q_reg[SUM_W-1]}}, sum_q_reg}) >>> shift_m3_reg;
  end

  assign term_i = term_i_reg;
  assign term_q = term_q_reg;

endmodule
