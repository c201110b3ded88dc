`include "mqr_defs.vh"

module mqr_trk_cordic #(
    parameter integer ID_W = 2
) (
    input wire clk,
    input wire rst_n,

    input wire            s_valid,
    input wire [    23:0] s_x,
    input wire [    23:0] s_y,
    input wire [ID_W-1:0] s_id,

    output wire            m_valid,
    output wire [    15:0] m_angle,
    output wire [ID_W-1:0] m_id
);

  localparam integer IN_W = 24;
  localparam integer W = 26;
  localparam integer STEPS = 14;

  function signed [15:0] atan_table;
    input [3:0] index;
    reg signed [15:0] value;
    begin
      case (index)
        `include "mqr_trk_atan_table.vh"
        default: value = 16'sd0;
      endcase
      atan_table = value;
    end
  endfunction

  reg                    valid_reg                                    [0:STEPS];
  reg signed  [   W-1:0] x_reg                                        [0:STEPS];
  reg signed  [   W-1:0] y_reg                                        [0:STEPS];
  reg signed  [    15:0] z_reg                                        [0:STEPS];
  reg         [ID_W-1:0] id_reg                                       [0:STEPS];

  wire signed [IN_W-1:0] in_x = s_x;
  wire signed [IN_W-1:0] in_y = s_y;
  wire signed [   W-1:0] wide_x = {{(W - IN_W) {in_x[IN_W-1]}}, in_x};
  wire signed [   W-1:0] wide_y = {{(W - IN_W) {in_y[IN_W-1]}}, in_y};

  // fold into the right half-plane
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg[0] <= 1'b0;
    end else begin
      valid_reg[0] <= s_valid;
    end
  end

  always @(posedge clk) begin
    id_reg[0] <= s_id;
    if (in_x < 0) begin
      x_reg[0] <= -wide_x;
      y_reg[0] <= -wide_y;
      z_reg[0] <= -16'sd32768;
    end else begin
      x_reg[0] <= wide_x;
      y_reg[0] <= wide_y;
      z_reg[0] <= 16'sd0;
    end
  end

  // micro-rotations
  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      wire signed [W-1:0] x_shift = x_reg[step] >>> step;
      wire signed [W-1:0] y_shift = y_reg[step] >>> step;
      wire signed [ 15:0] angle = atan_table(step);

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[step+1] <= 1'b0;
        end else begin
          valid_reg[step+1] <= valid_reg[step];
        end
      end

      always @(posedge clk) begin
        id_reg[step+1] <= id_reg[step];
        if (y_reg[step] >= 0) begin
          x_reg[step+1] <= x_reg[step] + y_shift;
          y_reg[step+1] <= y_reg[step] - x_shift;
          z_reg[step+1] <= z_reg[step] + angle;
        end else begin
          x_reg[step+1] <= x_reg[step] - y_shift;
          y_reg[step+1] <= y_reg[step] + x_shift;
          z_reg[step+1] <= z_reg[step] - angle;
        end
      end
    end
  endgenerate

  assign m_valid = valid_reg[STEPS];
  assign m_angle = z_reg[STEPS];
  assign m_id    = id_reg[STEPS];

endmodule
