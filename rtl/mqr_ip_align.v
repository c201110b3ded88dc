`include "mqr_defs.vh"

module mqr_ip_align #(
    parameter integer SUM_W  = 45,
    parameter integer FRAC_W = 18
) (
    input wire clk,
    input wire [`MQR_MAX_PORTS-1:0] active,
    input wire [`MQR_MAX_PORTS*`MQR_EXP_W-1:0] exp_in,
    input wire [`MQR_MAX_PORTS*5-1:0] lead_in,
    input wire [`MQR_MAX_PORTS*3-1:0] gain_in,
    input wire [`MQR_MAX_PORTS*2*SUM_W-1:0] v_in,
    output wire [`MQR_MAX_PORTS*`MQR_RE_W-1:0] h_out,
    output wire [`MQR_EXP_W-1:0] exp_out
);

  localparam integer NP = `MQR_MAX_PORTS;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer BIN_W = `MQR_BIN_W;
  localparam integer SHIFT_W = 6;
  // from this shift on the rounded value is 0
  localparam integer SHIFT_ZERO = SUM_W;
  localparam signed [7:0] K_ZERO = SHIFT_ZERO[7:0];
  localparam signed [7:0] K_FRAC = FRAC_W[7:0];
  // the channel exponent is held at E + 4, which keeps it inside its field
  // for estimate exponents up to 27
  localparam signed [7:0] EXP_HEADROOM = 8'sd4;

  // cycle 1
  reg signed [7:0] e_port;
  reg signed [7:0] e_max;
  reg [NP*8-1:0] x_next;
  reg [NP*8-1:0] x_reg;
  reg [NP*8-1:0] e_reg;
  reg signed [7:0] e_max_reg;
  reg [NP-1:0] active1_reg;
  integer p;

  always @(*) begin
    e_max = -8'sd32;
    for (p = 0; p < NP; p = p + 1) begin
      e_port = $signed({{2{exp_in[p*EXP_W+EXP_W-1]}}, exp_in[p*EXP_W+:EXP_W]});
      // an inactive port never wins the maximum
      x_next[p*8+:8] = active[p] ? e_port + $signed({3'b000, lead_in[p*5+:5]}) +
          $signed({5'b00000, gain_in[p*3+:3]}) : -8'sd64;
      if (active[p] && (e_port > e_max)) begin
        e_max = e_port;
      end
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < NP; p = p + 1) begin
      e_reg[p*8+:8] <= {{2{exp_in[p*EXP_W+EXP_W-1]}}, exp_in[p*EXP_W+:EXP_W]};
    end
    x_reg       <= x_next;
    e_max_reg   <= e_max;
    active1_reg <= active;
  end

  // cycle 2
  reg signed [7:0] x_max;
  reg signed [7:0] e_out;
  reg signed [7:0] k;
  reg [NP*SHIFT_W-1:0] shift_next;
  reg [NP*SHIFT_W-1:0] shift_reg;
  reg [EXP_W-1:0] exp_reg;
  reg [NP-1:0] active_reg;

  always @(*) begin
    x_max = -8'sd64;
    for (p = 0; p < NP; p = p + 1) begin
      if ($signed(x_reg[p*8+:8]) > x_max) begin
        x_max = $signed(x_reg[p*8+:8]);
      end
    end
    e_out = (x_max < -8'sd16) ? -8'sd32 : x_max - 8'sd16;
    if (e_out > e_max_reg + EXP_HEADROOM) begin
      e_out = e_max_reg + EXP_HEADROOM;
    end
    for (p = 0; p < NP; p = p + 1) begin
      k = e_out + K_FRAC - $signed(e_reg[p*8+:8]);
      if (k < 8'sd0) begin
        // only an inactive port, which is forced to zero
        shift_next[p*SHIFT_W+:SHIFT_W] = {SHIFT_W{1'b0}};
      end else if (k > K_ZERO) begin
        shift_next[p*SHIFT_W+:SHIFT_W] = SHIFT_ZERO[SHIFT_W-1:0];
      end else begin
        shift_next[p*SHIFT_W+:SHIFT_W] = k[SHIFT_W-1:0];
      end
    end
  end

  reg [NP*SHIFT_W-1:0] shift_d1_reg;
  reg [EXP_W-1:0] exp_d1_reg;
  reg [NP-1:0] active_d1_reg;
  reg [NP*SHIFT_W-1:0] shift_d_reg;
  reg [EXP_W-1:0] exp_d_reg;
  reg [NP-1:0] active_d_reg;

  // two more cycles while the taps are aligned and summed
  always @(posedge clk) begin
    shift_reg     <= shift_next;
    exp_reg       <= e_out[EXP_W-1:0];
    active_reg    <= active1_reg;
    shift_d1_reg  <= shift_reg;
    exp_d1_reg    <= exp_reg;
    active_d1_reg <= active_reg;
    shift_d_reg   <= shift_d1_reg;
    exp_d_reg     <= exp_d1_reg;
    active_d_reg  <= active_d1_reg;
  end

  // cycle 5: sat18((v + 2^(s-1)) >>> s) for s >= 1, formed as
  // ((v >>> (s - 1)) + 1) >>> 1 with the saturation decided on the shifted
  // value t, so that the increment is 19 bits wide; sat18(v) for s = 0
  function automatic [BIN_W-1:0] round_shift;
    input signed [SUM_W-1:0] v;
    input [SHIFT_W-1:0] s;
    reg signed [SUM_W-1:0] t;
    reg [BIN_W:0] t_inc;
    reg t_high;
    reg t_low_sat;
    reg v_high;
    reg v_low;
    begin
      t = v >>> (s - 1'b1);
      t_inc = t[BIN_W:0] + {{BIN_W{1'b0}}, 1'b1};
      // t >= 2^18 - 1 or t < -2^18 saturate
      t_high = !t[SUM_W-1] && ((|t[SUM_W-2:BIN_W]) || (&t[BIN_W-1:0]));
      t_low_sat = t[SUM_W-1] && !(&t[SUM_W-2:BIN_W]);
      v_high = !v[SUM_W-1] && (|v[SUM_W-2:BIN_W-1]);
      v_low = v[SUM_W-1] && !(&v[SUM_W-2:BIN_W-1]);
      if (s == {SHIFT_W{1'b0}}) begin
        round_shift = v_high ? {1'b0, {(BIN_W - 1) {1'b1}}} : v_low ? {1'b1, {(BIN_W - 1) {1'b0}}} : v[BIN_W-1:0];
      end else if (t_high) begin
        round_shift = {1'b0, {(BIN_W - 1) {1'b1}}};
      end else if (t_low_sat) begin
        round_shift = {1'b1, {(BIN_W - 1) {1'b0}}};
      end else begin
        round_shift = t_inc[BIN_W:1];
      end
    end
  endfunction

  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_port
      wire [SHIFT_W-1:0] s = shift_d_reg[gp*SHIFT_W+:SHIFT_W];
      wire signed [SUM_W-1:0] v_i = v_in[gp*2*SUM_W+:SUM_W];
      wire signed [SUM_W-1:0] v_q = v_in[gp*2*SUM_W+SUM_W+:SUM_W];
      // inactive ports read stale estimates, so they are forced to zero here
      assign h_out[gp*`MQR_RE_W+:BIN_W] = active_d_reg[gp] ? round_shift(v_i, s) : {BIN_W{1'b0}};
      assign h_out[gp*`MQR_RE_W+BIN_W+:BIN_W] = active_d_reg[gp] ? round_shift(
          v_q, s
      ) : {BIN_W{1'b0}};
    end
  endgenerate

  assign exp_out = exp_d_reg;

endmodule
