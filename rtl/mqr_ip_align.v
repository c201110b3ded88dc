`include "mqr_defs.vh"

module mqr_ip_align (
    input wire clk,
    input wire [`MQR_MAX_PORTS-1:0] active,
    input wire [`MQR_MAX_PORTS*`MQR_EXP_W-1:0] exp_in,
    input wire [`MQR_MAX_PORTS*`MQR_RE_W-1:0] h_in,
    output wire [`MQR_MAX_PORTS*`MQR_RE_W-1:0] h_out,
    output wire [`MQR_EXP_W-1:0] exp_out
);

  localparam integer NP = `MQR_MAX_PORTS;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer BIN_W = `MQR_BIN_W;
  localparam integer SHIFT_W = 5;
  localparam [SHIFT_W-1:0] SHIFT_MAX = BIN_W[SHIFT_W-1:0];

  reg signed [EXP_W-1:0] exp_max;
  reg [NP*SHIFT_W-1:0] shift_next;
  reg [NP*SHIFT_W-1:0] shift_reg;
  reg [EXP_W-1:0] exp_reg;
  reg signed [EXP_W:0] diff;
  integer p;

  // common exponent of the ports
  always @(*) begin
    exp_max = {1'b1, {(EXP_W - 1) {1'b0}}};
    for (p = 0; p < NP; p = p + 1) begin
      if (active[p] && ($signed(exp_in[p*EXP_W+:EXP_W]) > exp_max)) begin
        exp_max = $signed(exp_in[p*EXP_W+:EXP_W]);
      end
    end
    for (p = 0; p < NP; p = p + 1) begin
      diff = exp_max - $signed(exp_in[p*EXP_W+:EXP_W]);
      if (diff > $signed({2'b00, SHIFT_MAX})) begin
        shift_next[p*SHIFT_W+:SHIFT_W] = SHIFT_MAX;
      end else begin
        shift_next[p*SHIFT_W+:SHIFT_W] = diff[SHIFT_W-1:0];
      end
    end
  end

  reg [NP-1:0] active_reg;

  always @(posedge clk) begin
    shift_reg  <= shift_next;
    exp_reg    <= exp_max + 6'sd2;
    active_reg <= active;
  end

  function automatic [BIN_W-1:0] round_shift;
    input signed [BIN_W-1:0] x;
    input [SHIFT_W-1:0] s;
    reg signed [BIN_W:0] biased;
    reg signed [BIN_W:0] shifted;
    begin
      if (s == {SHIFT_W{1'b0}}) begin
        round_shift = x;
      end else begin
        biased = x + ($signed({{BIN_W{1'b0}}, 1'b1}) <<< (s - 1'b1));
        shifted = biased >>> s;
        round_shift = shifted[BIN_W-1:0];
      end
    end
  endfunction

  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_port
      wire [SHIFT_W-1:0] s = shift_reg[gp*SHIFT_W+:SHIFT_W];
      // inactive ports read stale estimates, so they are forced to zero here
      assign h_out[gp*`MQR_RE_W+:BIN_W] =
          active_reg[gp] ? round_shift(h_in[gp*`MQR_RE_W+:BIN_W], s) : {BIN_W{1'b0}};
      assign h_out[gp*`MQR_RE_W+BIN_W+:BIN_W] =
          active_reg[gp] ? round_shift(h_in[gp*`MQR_RE_W+BIN_W+:BIN_W], s) : {BIN_W{1'b0}};
    end
  endgenerate

  assign exp_out = exp_reg;

endmodule
