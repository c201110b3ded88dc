`include "mqr_defs.vh"

module mqr_trk_rotator #(
    parameter integer SIDE_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                     s_valid,
    input wire [`MQR_SAMPLE_W-1:0] s_data,
    input wire [             15:0] s_phase,
    input wire [       SIDE_W-1:0] s_side,

    output wire                     m_valid,
    output wire [`MQR_SAMPLE_W-1:0] m_data,
    output wire [       SIDE_W-1:0] m_side
);

  localparam integer IQ_W = `MQR_IQ_W;
  localparam integer PROD_W = 2 * IQ_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer FINE_W = 14;
  localparam integer FINE_PROD_W = IQ_W + 1 + FINE_W;
  localparam integer FINE_SHIFT = 23;
  localparam integer STEP_W = FINE_PROD_W - FINE_SHIFT;

  function signed [IQ_W-1:0] cos_table;
    input [9:0] index;
    reg signed [IQ_W-1:0] value;
    begin
      case (index)
        `include "mqr_trk_cos_table.vh"
        default: value = {IQ_W{1'b0}};
      endcase
      cos_table = value;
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

  // the fraction bits of the rounded sum are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [IQ_W-1:0] round_sat;
    input signed [SUM_W-1:0] sum;
    reg signed [SUM_W:0] rounded;
    reg signed [SUM_W-15:0] shifted;
    begin
      rounded = {sum[SUM_W-1], sum} + 34'sd16384;
      shifted = rounded[SUM_W:15];
      if (shifted > 32767) begin
        round_sat = 16'sh7fff;
      end else if (shifted < -32768) begin
        round_sat = 16'sh8000;
      end else begin
        round_sat = shifted[IQ_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // quarter-wave lookup
  wire        [              1:0] quadrant = s_phase[15:14];
  wire        [              9:0] index = s_phase[13:4];
  wire signed [         IQ_W-1:0] direct = cos_table(index);
  wire signed [         IQ_W-1:0] mirror = cos_table(~index);

  reg                             v1_reg;
  reg         [`MQR_SAMPLE_W-1:0] data1_reg;
  reg         [       SIDE_W-1:0] side1_reg;
  reg signed  [           IQ_W:0] cos1_reg;
  reg signed  [           IQ_W:0] sin1_reg;
  reg signed  [       FINE_W-1:0] fine1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      v1_reg <= 1'b0;
    end else begin
      v1_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    data1_reg <= s_data;
    side1_reg <= s_side;
    fine1_reg <= fine_table(s_phase[3:0]);
    case (quadrant)
      2'd0: begin
        cos1_reg <= {direct[IQ_W-1], direct};
        sin1_reg <= {mirror[IQ_W-1], mirror};
      end
      2'd1: begin
        cos1_reg <= -{mirror[IQ_W-1], mirror};
        sin1_reg <= {direct[IQ_W-1], direct};
      end
      2'd2: begin
        cos1_reg <= -{direct[IQ_W-1], direct};
        sin1_reg <= -{mirror[IQ_W-1], mirror};
      end
      default: begin
        cos1_reg <= {mirror[IQ_W-1], mirror};
        sin1_reg <= -{direct[IQ_W-1], direct};
      end
    endcase
  end

  // fine correction products
  reg                            vf1_reg;
  reg        [`MQR_SAMPLE_W-1:0] dataf1_reg;
  reg        [       SIDE_W-1:0] sidef1_reg;
  reg signed [           IQ_W:0] cosf1_reg;
  reg signed [           IQ_W:0] sinf1_reg;
  reg signed [  FINE_PROD_W-1:0] cos_fine_reg;
  reg signed [  FINE_PROD_W-1:0] sin_fine_reg;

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
    cos_fine_reg <= cos1_reg * fine1_reg;
    sin_fine_reg <= sin1_reg * fine1_reg;
  end

  // corrected cosine and sine, the fraction bits of the rounded products are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  FINE_PROD_W-1:0] cos_fine_round = cos_fine_reg + 31'sd4194304;
  wire signed [  FINE_PROD_W-1:0] sin_fine_round = sin_fine_reg + 31'sd4194304;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [       STEP_W-1:0] cos_step = cos_fine_round[FINE_PROD_W-1:FINE_SHIFT];
  wire signed [       STEP_W-1:0] sin_step = sin_fine_round[FINE_PROD_W-1:FINE_SHIFT];

  reg                             vf2_reg;
  reg         [`MQR_SAMPLE_W-1:0] dataf2_reg;
  reg         [       SIDE_W-1:0] sidef2_reg;
  reg signed  [           IQ_W:0] cosf2_reg;
  reg signed  [           IQ_W:0] sinf2_reg;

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
    cosf2_reg  <= cosf1_reg - {{(IQ_W + 1 - STEP_W) {sin_step[STEP_W-1]}}, sin_step};
    sinf2_reg  <= sinf1_reg + {{(IQ_W + 1 - STEP_W) {cos_step[STEP_W-1]}}, cos_step};
  end

  // products
  wire signed [  IQ_W-1:0] x_i = dataf2_reg[0+:IQ_W];
  wire signed [  IQ_W-1:0] x_q = dataf2_reg[IQ_W+:IQ_W];

  reg                      v2_reg;
  reg         [SIDE_W-1:0] side2_reg;
  reg signed  [  PROD_W:0] ic2_reg;
  reg signed  [  PROD_W:0] qs2_reg;
  reg signed  [  PROD_W:0] qc2_reg;
  reg signed  [  PROD_W:0] is2_reg;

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
    yi3_reg   <= ic2_reg + qs2_reg;
    yq3_reg   <= qc2_reg - is2_reg;
  end

  // rounding
  reg                     v4_reg;
  reg [       SIDE_W-1:0] side4_reg;
  reg [`MQR_SAMPLE_W-1:0] data4_reg;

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
