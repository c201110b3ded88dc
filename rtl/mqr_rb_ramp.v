`include "mqr_defs.vh"

module mqr_rb_ramp (
    input wire clk,

    input wire [2*`MQR_FFT_BIN_W-1:0] s_data,
    input wire [  `MQR_BIN_IDX_W-1:0] s_phase,

    output reg [`MQR_RE_W-1:0] m_data_reg
);

  // the bin's two fraction bits and the table's 16 are rounded off together
  localparam integer W = `MQR_FFT_BIN_W;
  localparam integer TABLE_W = 18;
  localparam integer OUT_W = `MQR_BIN_W;
  localparam integer FRAC = 18;
  localparam integer PROD_W = W + TABLE_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer ROUND_W = SUM_W - FRAC;
  localparam signed [ROUND_W:0] SAT_MAX = (1 <<< (OUT_W - 1)) - 1;
  localparam signed [ROUND_W:0] SAT_MIN = -(1 <<< (OUT_W - 1));
  localparam signed [SUM_W-1:0] ROUND_HALF = 1 <<< (FRAC - 1);

  // table lookup
  wire signed [TABLE_W-1:0] cos_value;
  wire signed [TABLE_W-1:0] sin_value;
  reg [1:0] look_quadrant_reg;
  reg signed [W-1:0] look_i_reg;
  reg signed [W-1:0] look_q_reg;

  mqr_rb_ramp_table u_table (
      .clk      (clk),
      .en       (1'b1),
      .index    (s_phase[8:0]),
      .cos_value(cos_value),
      .sin_value(sin_value)
  );

  always @(posedge clk) begin
    look_quadrant_reg <= s_phase[10:9];
    look_i_reg        <= s_data[0+:W];
    look_q_reg        <= s_data[W+:W];
  end

  // partial products, the table value split at bit 7
  localparam integer LOW_W = 7;
  localparam integer PART_W = W + TABLE_W - LOW_W;

  wire signed [TABLE_W-LOW_W:0] cos_high = {1'b0, cos_value[TABLE_W-1:LOW_W]};
  wire signed [LOW_W:0] cos_low = {1'b0, cos_value[LOW_W-1:0]};
  wire signed [TABLE_W-LOW_W:0] sin_high = {1'b0, sin_value[TABLE_W-1:LOW_W]};
  wire signed [LOW_W:0] sin_low = {1'b0, sin_value[LOW_W-1:0]};

  reg [1:0] part_quadrant_reg;
  reg signed [PART_W-1:0] part_ic_high_reg;
  reg signed [PART_W-1:0] part_ic_low_reg;
  reg signed [PART_W-1:0] part_qs_high_reg;
  reg signed [PART_W-1:0] part_qs_low_reg;
  reg signed [PART_W-1:0] part_is_high_reg;
  reg signed [PART_W-1:0] part_is_low_reg;
  reg signed [PART_W-1:0] part_qc_high_reg;
  reg signed [PART_W-1:0] part_qc_low_reg;

  always @(posedge clk) begin
    part_quadrant_reg <= look_quadrant_reg;
    part_ic_high_reg  <= look_i_reg * cos_high;
    part_ic_low_reg   <= look_i_reg * cos_low;
    part_qs_high_reg  <= look_q_reg * sin_high;
    part_qs_low_reg   <= look_q_reg * sin_low;
    part_is_high_reg  <= look_i_reg * sin_high;
    part_is_low_reg   <= look_i_reg * sin_low;
    part_qc_high_reg  <= look_q_reg * cos_high;
    part_qc_low_reg   <= look_q_reg * cos_low;
  end

  // products
  function signed [PROD_W-1:0] join_parts;
    input signed [PART_W-1:0] high;
    input signed [PART_W-1:0] low;
    begin
      join_parts = {high[PROD_W-LOW_W-1:0], {LOW_W{1'b0}}} + {{(PROD_W - PART_W) {low[PART_W-1]}}, low};
    end
  endfunction

  reg [1:0] mult_quadrant_reg;
  reg signed [PROD_W-1:0] mult_ic_reg;
  reg signed [PROD_W-1:0] mult_qs_reg;
  reg signed [PROD_W-1:0] mult_is_reg;
  reg signed [PROD_W-1:0] mult_qc_reg;

  always @(posedge clk) begin
    mult_quadrant_reg <= part_quadrant_reg;
    mult_ic_reg       <= join_parts(part_ic_high_reg, part_ic_low_reg);
    mult_qs_reg       <= join_parts(part_qs_high_reg, part_qs_low_reg);
    mult_is_reg       <= join_parts(part_is_high_reg, part_is_low_reg);
    mult_qc_reg       <= join_parts(part_qc_high_reg, part_qc_low_reg);
  end

  // sums
  reg [1:0] sum_quadrant_reg;
  reg signed [SUM_W-1:0] sum_u_reg;
  reg signed [SUM_W-1:0] sum_v_reg;

  always @(posedge clk) begin
    sum_quadrant_reg <= mult_quadrant_reg;
    sum_u_reg <= {mult_ic_reg[PROD_W-1], mult_ic_reg} - {mult_qs_reg[PROD_W-1], mult_qs_reg};
    sum_v_reg <= {mult_is_reg[PROD_W-1], mult_is_reg} + {mult_qc_reg[PROD_W-1], mult_qc_reg};
  end

  // round, quarter turns, saturate
  wire signed [SUM_W-1:0] round_u_sum = sum_u_reg + ROUND_HALF;
  wire signed [SUM_W-1:0] round_v_sum = sum_v_reg + ROUND_HALF;
  wire signed [ROUND_W:0] round_u = {round_u_sum[SUM_W-1], round_u_sum[SUM_W-1:FRAC]};
  wire signed [ROUND_W:0] round_v = {round_v_sum[SUM_W-1], round_v_sum[SUM_W-1:FRAC]};
  reg signed  [ROUND_W:0] turn_i;
  reg signed  [ROUND_W:0] turn_q;

  always @(*) begin
    case (sum_quadrant_reg)
      2'd0: begin
        turn_i = round_u;
        turn_q = round_v;
      end
      2'd1: begin
        turn_i = -round_v;
        turn_q = round_u;
      end
      2'd2: begin
        turn_i = -round_u;
        turn_q = -round_v;
      end
      default: begin
        turn_i = round_v;
        turn_q = -round_u;
      end
    endcase
  end

  wire signed [ROUND_W:0] clip_i = (turn_i > SAT_MAX) ? SAT_MAX : (turn_i < SAT_MIN) ? SAT_MIN : turn_i;
  wire signed [ROUND_W:0] clip_q = (turn_q > SAT_MAX) ? SAT_MAX : (turn_q < SAT_MIN) ? SAT_MIN : turn_q;
  wire signed [OUT_W-1:0] sat_i = clip_i[OUT_W-1:0];
  wire signed [OUT_W-1:0] sat_q = clip_q[OUT_W-1:0];

  always @(posedge clk) begin
    m_data_reg <= {sat_q, sat_i};
  end

endmodule
