`include "mqr_defs.vh"
`include "mqr_eq_defs.vh"

module mqr_eq_precode #(
    parameter integer ITEM_W = 1
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire item_valid,
    input wire [`MQR_PRECODE_ADDR_W-1:0] item_address,
    input wire [`MQR_MAX_PORTS*`MQR_RE_W-1:0] item_h,
    input wire [ITEM_W-1:0] item_side,
    output wire heff_valid,
    output wire [2*`MQR_EQ_HEFF_RE_W-1:0] heff,
    output wire [ITEM_W-1:0] heff_side
);

  localparam integer NP = `MQR_MAX_PORTS;
  localparam integer BIN_W = `MQR_BIN_W;
  localparam integer RE_W = `MQR_RE_W;
  localparam integer COEF_W = `MQR_EQ_COEF_W;
  localparam integer HEFF_W = `MQR_EQ_HEFF_W;
  localparam integer PROD_W = BIN_W + COEF_W;
  localparam integer PART_W = PROD_W + 1;
  localparam integer HALF_W = PROD_W + 2;
  localparam integer SUM_W = PROD_W + 3;
  localparam integer DROP = `MQR_EQ_COEF_FRAC - 1 - `MQR_EQ_HEFF_FRAC;
  localparam integer NE = 2 * NP;
  localparam integer LOW_W = COEF_W / 2 - 1;
  localparam integer HIGH_W = COEF_W - LOW_W;
  localparam integer HIGH_PROD_W = BIN_W + HIGH_W;
  localparam integer LOW_PROD_W = BIN_W + LOW_W + 1;

  integer e;

  wire [8*2*COEF_W-1:0] rom_coef;

  mqr_eq_precode_rom u_rom (
      .address(item_address),
      .coef   (rom_coef)
  );

  // control through the stages
  reg [3:0] valid_reg;
  reg [ITEM_W-1:0] side_reg[0:3];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg <= 4'b0000;
    end else begin
      valid_reg <= {valid_reg[2:0], item_valid};
    end
  end

  always @(posedge clk) begin
    side_reg[0] <= item_side;
    side_reg[1] <= side_reg[0];
    side_reg[2] <= side_reg[1];
    side_reg[3] <= side_reg[2];
  end

  // operands, one copy for each half of the products, so that no register
  // drives more than two multipliers. the second copies load only with an
  // item, which keeps synthesis from joining them with the first
  reg [NP*RE_W-1:0] h_low_reg;
  reg [NP*RE_W-1:0] h_high_reg;
  reg [8*2*COEF_W-1:0] coef_i_reg;
  reg [8*2*COEF_W-1:0] coef_q_reg;

  always @(posedge clk) begin
    h_low_reg  <= item_h;
    coef_i_reg <= rom_coef;
    if (item_valid) begin
      h_high_reg <= item_h;
      coef_q_reg <= rom_coef;
    end
  end

  // products, entry e is port e % 4 of layer e / 4; each coefficient is
  // split into a signed upper and an unsigned lower part, whose products
  // are joined in the next stage
  reg signed [HIGH_PROD_W-1:0] ii_high_reg[0:NE-1];
  reg signed [HIGH_PROD_W-1:0] qq_high_reg[0:NE-1];
  reg signed [HIGH_PROD_W-1:0] iq_high_reg[0:NE-1];
  reg signed [HIGH_PROD_W-1:0] qi_high_reg[0:NE-1];
  reg signed [LOW_PROD_W-1:0] ii_low_reg[0:NE-1];
  reg signed [LOW_PROD_W-1:0] qq_low_reg[0:NE-1];
  reg signed [LOW_PROD_W-1:0] iq_low_reg[0:NE-1];
  reg signed [LOW_PROD_W-1:0] qi_low_reg[0:NE-1];
  reg signed [BIN_W-1:0] h_i[0:NE-1];
  reg signed [BIN_W-1:0] h_q[0:NE-1];
  reg signed [HIGH_W-1:0] p_i_high[0:NE-1];
  reg signed [HIGH_W-1:0] p_q_high[0:NE-1];
  reg signed [LOW_W:0] p_i_low[0:NE-1];
  reg signed [LOW_W:0] p_q_low[0:NE-1];
  reg signed [HIGH_W-1:0] p_i_high_q[0:NE-1];
  reg signed [HIGH_W-1:0] p_q_high_q[0:NE-1];
  reg signed [LOW_W:0] p_i_low_q[0:NE-1];
  reg signed [LOW_W:0] p_q_low_q[0:NE-1];

  // h of layers 0 and 1 from one copy, of layers 2 and 3 from the other;
  // coefficients times h.I from one copy, times h.Q from the other
  always @(*) begin
    for (e = 0; e < NE; e = e + 1) begin
      if (e < NP) begin
        h_i[e] = h_low_reg[(e%NP)*RE_W+:BIN_W];
        h_q[e] = h_low_reg[(e%NP)*RE_W+BIN_W+:BIN_W];
      end else begin
        h_i[e] = h_high_reg[(e%NP)*RE_W+:BIN_W];
        h_q[e] = h_high_reg[(e%NP)*RE_W+BIN_W+:BIN_W];
      end
      p_i_high[e] = coef_i_reg[e*2*COEF_W+LOW_W+:HIGH_W];
      p_q_high[e] = coef_i_reg[e*2*COEF_W+COEF_W+LOW_W+:HIGH_W];
      p_i_low[e] = {1'b0, coef_i_reg[e*2*COEF_W+:LOW_W]};
      p_q_low[e] = {1'b0, coef_i_reg[e*2*COEF_W+COEF_W+:LOW_W]};
      p_i_high_q[e] = coef_q_reg[e*2*COEF_W+LOW_W+:HIGH_W];
      p_q_high_q[e] = coef_q_reg[e*2*COEF_W+COEF_W+LOW_W+:HIGH_W];
      p_i_low_q[e] = {1'b0, coef_q_reg[e*2*COEF_W+:LOW_W]};
      p_q_low_q[e] = {1'b0, coef_q_reg[e*2*COEF_W+COEF_W+:LOW_W]};
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < NE; e = e + 1) begin
      ii_high_reg[e] <= h_i[e] * p_i_high[e];
      iq_high_reg[e] <= h_i[e] * p_q_high[e];
      ii_low_reg[e]  <= h_i[e] * p_i_low[e];
      iq_low_reg[e]  <= h_i[e] * p_q_low[e];
      qq_high_reg[e] <= h_q[e] * p_q_high_q[e];
      qi_high_reg[e] <= h_q[e] * p_i_high_q[e];
      qq_low_reg[e]  <= h_q[e] * p_q_low_q[e];
      qi_low_reg[e]  <= h_q[e] * p_i_low_q[e];
    end
  end

  function automatic signed [PART_W-1:0] joined;
    input signed [HIGH_PROD_W-1:0] high;
    input signed [LOW_PROD_W-1:0] low;
    begin
      joined = $signed({high[HIGH_PROD_W-1], high, {LOW_W{1'b0}}}) +
          $signed({{(PART_W - LOW_PROD_W) {low[LOW_PROD_W-1]}}, low});
    end
  endfunction

  // port pairs, ports 0 and 1 then 2 and 3 of each layer
  reg signed [HALF_W-1:0] half_i_reg[0:3];
  reg signed [HALF_W-1:0] half_q_reg[0:3];
  reg signed [PART_W-1:0] part_i[0:NE-1];
  reg signed [PART_W-1:0] part_q[0:NE-1];

  always @(*) begin
    for (e = 0; e < NE; e = e + 1) begin
      part_i[e] = joined(ii_high_reg[e], ii_low_reg[e]) - joined(qq_high_reg[e], qq_low_reg[e]);
      part_q[e] = joined(iq_high_reg[e], iq_low_reg[e]) + joined(qi_high_reg[e], qi_low_reg[e]);
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < 4; e = e + 1) begin
      half_i_reg[e] <= $signed(
          {part_i[2*e][PART_W-1], part_i[2*e]}
      ) + $signed(
          {part_i[2*e+1][PART_W-1], part_i[2*e+1]}
      );
      half_q_reg[e] <= $signed(
          {part_q[2*e][PART_W-1], part_q[2*e]}
      ) + $signed(
          {part_q[2*e+1][PART_W-1], part_q[2*e+1]}
      );
    end
  end

  // sum over the ports, rounding and saturation
  function automatic [HEFF_W-1:0] round_heff;
    input signed [HALF_W-1:0] low;
    input signed [HALF_W-1:0] high;
    reg signed [SUM_W-1:0] total;
    reg signed [SUM_W-DROP-1:0] kept;
    begin
      total = $signed({low[HALF_W-1], low}) + $signed({high[HALF_W-1], high}) +
          $signed({{(SUM_W - DROP) {1'b0}}, 1'b1, {(DROP - 1) {1'b0}}});
      kept = total[SUM_W-1:DROP];
      if (kept > $signed({{(SUM_W - DROP - HEFF_W + 1) {1'b0}}, {(HEFF_W - 1) {1'b1}}})) begin
        round_heff = {1'b0, {(HEFF_W - 1) {1'b1}}};
      end else if (kept < $signed(
              {{(SUM_W - DROP - HEFF_W + 1) {1'b1}}, {(HEFF_W - 1) {1'b0}}}
          )) begin
        round_heff = {1'b1, {(HEFF_W - 1) {1'b0}}};
      end else begin
        round_heff = kept[HEFF_W-1:0];
      end
    end
  endfunction

  reg [2*`MQR_EQ_HEFF_RE_W-1:0] heff_reg;

  always @(posedge clk) begin
    heff_reg <= {
      round_heff(half_q_reg[2], half_q_reg[3]),
      round_heff(half_i_reg[2], half_i_reg[3]),
      round_heff(half_q_reg[0], half_q_reg[1]),
      round_heff(half_i_reg[0], half_i_reg[1])
    };
  end

  assign heff_valid = valid_reg[3];
  assign heff = heff_reg;
  assign heff_side = side_reg[3];

endmodule
