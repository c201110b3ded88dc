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

  // operands
  reg [NP*RE_W-1:0] h_reg;
  reg [8*2*COEF_W-1:0] coef_reg;

  always @(posedge clk) begin
    h_reg <= item_h;
    coef_reg <= rom_coef;
  end

  // products, entry e is port e % 4 of layer e / 4
  reg signed [PROD_W-1:0] ii_reg[0:NE-1];
  reg signed [PROD_W-1:0] qq_reg[0:NE-1];
  reg signed [PROD_W-1:0] iq_reg[0:NE-1];
  reg signed [PROD_W-1:0] qi_reg[0:NE-1];
  reg signed [BIN_W-1:0] h_i[0:NE-1];
  reg signed [BIN_W-1:0] h_q[0:NE-1];
  reg signed [COEF_W-1:0] p_i[0:NE-1];
  reg signed [COEF_W-1:0] p_q[0:NE-1];

  always @(*) begin
    for (e = 0; e < NE; e = e + 1) begin
      h_i[e] = h_reg[(e%NP)*RE_W+:BIN_W];
      h_q[e] = h_reg[(e%NP)*RE_W+BIN_W+:BIN_W];
      p_i[e] = coef_reg[e*2*COEF_W+:COEF_W];
      p_q[e] = coef_reg[e*2*COEF_W+COEF_W+:COEF_W];
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < NE; e = e + 1) begin
      ii_reg[e] <= h_i[e] * p_i[e];
      qq_reg[e] <= h_q[e] * p_q[e];
      iq_reg[e] <= h_i[e] * p_q[e];
      qi_reg[e] <= h_q[e] * p_i[e];
    end
  end

  // port pairs, ports 0 and 1 then 2 and 3 of each layer
  reg signed [HALF_W-1:0] half_i_reg[0:3];
  reg signed [HALF_W-1:0] half_q_reg[0:3];
  reg signed [PART_W-1:0] part_i[0:NE-1];
  reg signed [PART_W-1:0] part_q[0:NE-1];

  always @(*) begin
    for (e = 0; e < NE; e = e + 1) begin
      part_i[e] = $signed({ii_reg[e][PROD_W-1], ii_reg[e]}) -
          $signed({qq_reg[e][PROD_W-1], qq_reg[e]});
      part_q[e] = $signed({iq_reg[e][PROD_W-1], iq_reg[e]}) +
          $signed({qi_reg[e][PROD_W-1], qi_reg[e]});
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
