module mqr_crs_accum #(
    parameter integer WIDTH = 48,
    parameter integer LOW_W = 24
) (
    input wire clk,

    input wire clear,
    input wire load,
    input wire valid,
    input wire [WIDTH-1:0] value,

    output wire [WIDTH-1:0] sum
);

  localparam integer HIGH_W = WIDTH - LOW_W;

  // the carry out of the low half joins the high half one cycle later
  reg [LOW_W-1:0] low_reg;
  reg [HIGH_W-1:0] high_reg;
  reg carry_reg;

  wire [LOW_W:0] low_sum = {1'b0, low_reg} + {1'b0, value[LOW_W-1:0]};
  wire [HIGH_W-1:0] high_sum = high_reg + value[WIDTH-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, carry_reg};

  always @(posedge clk) begin
    if (clear) begin
      low_reg   <= {LOW_W{1'b0}};
      high_reg  <= {HIGH_W{1'b0}};
      carry_reg <= 1'b0;
    end else if (valid && load) begin
      low_reg   <= value[LOW_W-1:0];
      high_reg  <= value[WIDTH-1:LOW_W];
      carry_reg <= 1'b0;
    end else if (valid) begin
      low_reg   <= low_sum[LOW_W-1:0];
      high_reg  <= high_sum;
      carry_reg <= low_sum[LOW_W];
    end
  end

  assign sum = {high_reg + {{(HIGH_W - 1) {1'b0}}, carry_reg}, low_reg};

endmodule
