`include "mqr_defs.vh"

module mqr_trk_rotator #(
    parameter integer SIDE_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                          s_valid,
    input wire [`MQR_COND_SAMPLE_W-1:0] s_data,
    input wire [                  15:0] s_phase,
    input wire [            SIDE_W-1:0] s_side,

    output wire                          m_valid,
    output wire [`MQR_COND_SAMPLE_W-1:0] m_data,
    output wire [            SIDE_W-1:0] m_side
);

  localparam integer SAMPLE_W = `MQR_COND_SAMPLE_W;
  localparam integer COND_W = `MQR_COND_W;
  localparam integer TABLE_W = 24;
  localparam integer COARSE_W = TABLE_W + 1;
  localparam integer TRUNCATE = 6;
  localparam integer SHORT_W = COARSE_W - TRUNCATE;
  localparam integer FINE_W = 21;
  localparam integer VERSINE_W = 10;
  localparam integer CORR_W = SHORT_W + FINE_W + 1;
  localparam integer FINE_SHIFT = 23;
  localparam integer STEP_W = CORR_W - FINE_SHIFT;
  localparam integer PAIR_W = COARSE_W + 2;
  localparam integer PAIR_FRAC = 25;
  localparam integer PROD_W = COND_W + PAIR_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer ROUND_W = SUM_W - PAIR_FRAC;

  function [2*TABLE_W-1:0] octant_table;
    input [8:0] index;
    reg [2*TABLE_W-1:0] value;
    begin
      case (index)
        `include "mqr_trk_octant_table.vh"
        default: value = {2 * TABLE_W{1'b0}};
      endcase
      octant_table = value;
    end
  endfunction

  function signed [FINE_W-1:0] fine_table;
    input [3:0] index;
    reg signed [FINE_W-1:0] value;
    begin
      case (index)
        `include "mqr_trk_fine_table.vh"
        default: value = {FINE_W{1'b0}};
      endcase
      fine_table = value;
    end
  endfunction

  function signed [VERSINE_W-1:0] versine_table;
    input [3:0] index;
    reg signed [VERSINE_W-1:0] value;
    begin
      case (index)
        `include "mqr_trk_versine_table.vh"
        default: value = {VERSINE_W{1'b0}};
      endcase
      versine_table = value;
    end
  endfunction

  // the fraction bits of the rounded sum are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [COND_W-1:0] round_sat;
    input signed [SUM_W-1:0] sum;
    reg signed [  SUM_W:0] rounded;
    reg signed [ROUND_W:0] shifted;
    begin
      rounded = {sum[SUM_W-1], sum} + (1 <<< (PAIR_FRAC - 1));
      shifted = rounded[SUM_W:PAIR_FRAC];
      if (shifted > (1 <<< (COND_W - 1)) - 1) begin
        round_sat = {1'b0, {(COND_W - 1) {1'b1}}};
      end else if (shifted < -(1 <<< (COND_W - 1))) begin
        round_sat = {1'b1, {(COND_W - 1) {1'b0}}};
      end else begin
        round_sat = shifted[COND_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // eighth-wave lookup
  wire        [          1:0] quadrant = s_phase[15:14];
  wire                        upper = s_phase[13];
  wire        [          8:0] index = upper ? ~s_phase[12:4] : s_phase[12:4];
  wire        [2*TABLE_W-1:0] entry = octant_table(index);
  wire        [  TABLE_W-1:0] entry_cos = entry[TABLE_W+:TABLE_W];
  wire        [  TABLE_W-1:0] entry_sin = entry[0+:TABLE_W];
  wire signed [ COARSE_W-1:0] near = {1'b0, upper ? entry_sin : entry_cos};
  wire signed [ COARSE_W-1:0] far = {1'b0, upper ? entry_cos : entry_sin};

  reg                         v1_reg;
  reg         [ SAMPLE_W-1:0] data1_reg;
  reg         [   SIDE_W-1:0] side1_reg;
  reg signed  [ COARSE_W-1:0] cos1_reg;
  reg signed  [ COARSE_W-1:0] sin1_reg;
  reg signed  [   FINE_W-1:0] fine1_reg;
  reg signed  [VERSINE_W-1:0] versine1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      v1_reg <= 1'b0;
    end else begin
      v1_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    data1_reg    <= s_data;
    side1_reg    <= s_side;
    fine1_reg    <= fine_table(s_phase[3:0]);
    versine1_reg <= versine_table(s_phase[3:0]);
    case (quadrant)
      2'd0: begin
        cos1_reg <= near;
        sin1_reg <= far;
      end
      2'd1: begin
        cos1_reg <= -far;
        sin1_reg <= near;
      end
      2'd2: begin
        cos1_reg <= -near;
        sin1_reg <= -far;
      end
      default: begin
        cos1_reg <= far;
        sin1_reg <= -near;
      end
    endcase
  end

  // fine rotation products
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ SHORT_W-1:0] cos_short = cos1_reg[COARSE_W-1:TRUNCATE];
  wire signed [ SHORT_W-1:0] sin_short = sin1_reg[COARSE_W-1:TRUNCATE];
  /* verilator lint_on UNUSEDSIGNAL */

  reg                        vf1_reg;
  reg         [SAMPLE_W-1:0] dataf1_reg;
  reg         [  SIDE_W-1:0] sidef1_reg;
  reg signed  [COARSE_W-1:0] cosf1_reg;
  reg signed  [COARSE_W-1:0] sinf1_reg;
  reg signed  [  CORR_W-1:0] cos_corr_reg;
  reg signed  [  CORR_W-1:0] sin_corr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      vf1_reg <= 1'b0;
    end else begin
      vf1_reg <= v1_reg;
    end
  end

  always @(posedge clk) begin
    dataf1_reg   <= data1_reg;
    sidef1_reg   <= side1_reg;
    cosf1_reg    <= cos1_reg;
    sinf1_reg    <= sin1_reg;
    cos_corr_reg <= cos_short * versine1_reg + sin_short * fine1_reg;
    sin_corr_reg <= sin_short * versine1_reg - cos_short * fine1_reg;
  end

  // corrected cosine and sine, the fraction bits of the rounded corrections are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  CORR_W-1:0] cos_corr_round = cos_corr_reg + (1 <<< (FINE_SHIFT - 1));
  wire signed [  CORR_W-1:0] sin_corr_round = sin_corr_reg + (1 <<< (FINE_SHIFT - 1));
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [  STEP_W-1:0] cos_step = cos_corr_round[CORR_W-1:FINE_SHIFT];
  wire signed [  STEP_W-1:0] sin_step = sin_corr_round[CORR_W-1:FINE_SHIFT];

  reg                        vf2_reg;
  reg         [SAMPLE_W-1:0] dataf2_reg;
  reg         [  SIDE_W-1:0] sidef2_reg;
  reg signed  [  PAIR_W-1:0] cosf2_reg;
  reg signed  [  PAIR_W-1:0] sinf2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      vf2_reg <= 1'b0;
    end else begin
      vf2_reg <= vf1_reg;
    end
  end

  always @(posedge clk) begin
    dataf2_reg <= dataf1_reg;
    sidef2_reg <= sidef1_reg;
    cosf2_reg  <= {cosf1_reg[COARSE_W-1], cosf1_reg, 1'b0} - {{(PAIR_W - STEP_W) {cos_step[STEP_W-1]}}, cos_step};
    sinf2_reg  <= {sinf1_reg[COARSE_W-1], sinf1_reg, 1'b0} - {{(PAIR_W - STEP_W) {sin_step[STEP_W-1]}}, sin_step};
  end

  // products
  wire signed [COND_W-1:0] x_i = dataf2_reg[0+:COND_W];
  wire signed [COND_W-1:0] x_q = dataf2_reg[COND_W+:COND_W];

  reg                      v2_reg;
  reg         [SIDE_W-1:0] side2_reg;
  reg signed  [PROD_W-1:0] ic2_reg;
  reg signed  [PROD_W-1:0] qs2_reg;
  reg signed  [PROD_W-1:0] qc2_reg;
  reg signed  [PROD_W-1:0] is2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      v2_reg <= 1'b0;
    end else begin
      v2_reg <= vf2_reg;
    end
  end

  always @(posedge clk) begin
    side2_reg <= sidef2_reg;
    ic2_reg   <= x_i * cosf2_reg;
    qs2_reg   <= x_q * sinf2_reg;
    qc2_reg   <= x_q * cosf2_reg;
    is2_reg   <= x_i * sinf2_reg;
  end

  // sums
  reg                     v3_reg;
  reg        [SIDE_W-1:0] side3_reg;
  reg signed [ SUM_W-1:0] yi3_reg;
  reg signed [ SUM_W-1:0] yq3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      v3_reg <= 1'b0;
    end else begin
      v3_reg <= v2_reg;
    end
  end

  always @(posedge clk) begin
    side3_reg <= side2_reg;
    yi3_reg   <= {ic2_reg[PROD_W-1], ic2_reg} + {qs2_reg[PROD_W-1], qs2_reg};
    yq3_reg   <= {qc2_reg[PROD_W-1], qc2_reg} - {is2_reg[PROD_W-1], is2_reg};
  end

  // rounding
  reg                v4_reg;
  reg [  SIDE_W-1:0] side4_reg;
  reg [SAMPLE_W-1:0] data4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      v4_reg <= 1'b0;
    end else begin
      v4_reg <= v3_reg;
    end
  end

  always @(posedge clk) begin
    side4_reg <= side3_reg;
    data4_reg <= {round_sat(yq3_reg), round_sat(yi3_reg)};
  end

  assign m_valid = v4_reg;
  assign m_data  = data4_reg;
  assign m_side  = side4_reg;

endmodule
