`include "mqr_defs.vh"

module mqr_crs_ls #(
    parameter integer SIDE_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire s_valid,
    input wire [`MQR_EST_RE_W-1:0] s_data,
    input wire s_seq_even,
    input wire s_seq_odd,
    input wire [SIDE_W-1:0] s_side,

    output reg m_valid_reg,
    output reg [`MQR_EST_RE_W-1:0] m_data_reg,
    output reg [SIDE_W-1:0] m_side_reg
);

  localparam integer W = `MQR_EST_W;
  localparam integer T_W = W + 2;
  localparam signed [T_W-1:0] SAT_MAX = (1 <<< (W - 1)) - 1;
  localparam signed [T_W-1:0] SAT_MIN = -(1 <<< (W - 1));

  // y times conj(r) times root two, exact before the saturation
  wire signed [T_W-1:0] x = {{2{s_data[W-1]}}, s_data[0+:W]};
  wire signed [T_W-1:0] y = {{2{s_data[2*W-1]}}, s_data[W+:W]};
  wire signed [T_W-1:0] x_a = s_seq_even ? -x : x;
  wire signed [T_W-1:0] y_a = s_seq_even ? -y : y;
  wire signed [T_W-1:0] x_b = s_seq_odd ? -x : x;
  wire signed [T_W-1:0] y_b = s_seq_odd ? -y : y;

  reg t_valid_reg;
  reg signed [T_W-1:0] t_i_reg;
  reg signed [T_W-1:0] t_q_reg;
  reg [SIDE_W-1:0] t_side_reg;

  always @(posedge clk) begin
    t_i_reg    <= x_a + y_b;
    t_q_reg    <= y_a - x_b;
    t_side_reg <= s_side;
  end

  // saturation to 24 bits, which a sum of two clipped parts (+2^24) exceeds
  reg p_valid_reg;
  reg signed [W-1:0] p_i_reg;
  reg signed [W-1:0] p_q_reg;
  reg [SIDE_W-1:0] p_side_reg;

  always @(posedge clk) begin
    p_i_reg    <= (t_i_reg > SAT_MAX) ? SAT_MAX[W-1:0] : (t_i_reg < SAT_MIN) ? SAT_MIN[W-1:0] : t_i_reg[W-1:0];
    p_q_reg    <= (t_q_reg > SAT_MAX) ? SAT_MAX[W-1:0] : (t_q_reg < SAT_MIN) ? SAT_MIN[W-1:0] : t_q_reg[W-1:0];
    p_side_reg <= t_side_reg;
  end

  always @(posedge clk) begin
    m_data_reg <= {p_q_reg, p_i_reg};
    m_side_reg <= p_side_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      t_valid_reg <= 1'b0;
      p_valid_reg <= 1'b0;
      m_valid_reg <= 1'b0;
    end else begin
      t_valid_reg <= s_valid;
      p_valid_reg <= t_valid_reg;
      m_valid_reg <= p_valid_reg;
    end
  end

endmodule
