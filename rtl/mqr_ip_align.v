`include "mqr_defs.vh"

module mqr_ip_align #(
    parameter integer SUM_W  = 54,
    parameter integer FRAC_W = 24
) (
    input wire clk,
    input wire [`MQR_MAX_PORTS-1:0] active,
    input wire [`MQR_MAX_PORTS*`MQR_EXP_W-1:0] exp_in,
    input wire [`MQR_MAX_PORTS*2*SUM_W-1:0] v_in,
    output wire [`MQR_MAX_PORTS*`MQR_RE_W-1:0] h_out,
    output wire [`MQR_EXP_W-1:0] exp_out
);

  localparam integer NP = `MQR_MAX_PORTS;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer BIN_W = `MQR_BIN_W;
  localparam integer E_W = 8;
  localparam integer SHIFT_W = 6;
  localparam integer MAG_W = SUM_W - 1;
  localparam integer LENGTH_W = 6;
  // the rounded values are taken from s = v >>> (k - 1), one bit wider
  localparam integer S_W = BIN_W + 1;
  // c_0 = X - (BIN_W - 1) - FRAC_W, and c is at least E_max + 1 - FRAC_W
  localparam integer C0_OFFSET_INT = BIN_W - 1 + FRAC_W;
  localparam integer C_MIN_OFFSET_INT = FRAC_W - 1;
  localparam integer EXP_FLOOR_INT = -(2 ** (EXP_W - 1));
  localparam integer SHIFT_MAX_INT = 2 ** SHIFT_W - 1;
  localparam signed [E_W-1:0] C0_OFFSET = C0_OFFSET_INT[E_W-1:0];
  localparam signed [E_W-1:0] C_MIN_OFFSET = C_MIN_OFFSET_INT[E_W-1:0];
  // k - 1 = c + FRAC_W - 1 - E_ap
  localparam signed [E_W-1:0] K_OFFSET = C_MIN_OFFSET_INT[E_W-1:0];
  localparam signed [E_W-1:0] EXP_FLOOR = EXP_FLOOR_INT[E_W-1:0];
  localparam signed [E_W-1:0] SHIFT_MAX = SHIFT_MAX_INT[E_W-1:0];
  localparam [S_W-1:0] S_TOP = {1'b0, {(S_W - 1) {1'b1}}};
  localparam [S_W-1:0] S_BOTTOM = {1'b1, {(S_W - 1) {1'b0}}};
  localparam integer DELAY = 5;

  integer p;

  // port exponents and c_min, formed with the estimates and carried to the
  // beat's sums
  reg signed [E_W-1:0] e_port;
  reg signed [E_W-1:0] e_max;
  reg signed [E_W-1:0] c_min;

  always @(*) begin
    e_max = EXP_FLOOR;
    for (p = 0; p < NP; p = p + 1) begin
      e_port = $signed({{(E_W - EXP_W) {exp_in[p*EXP_W+EXP_W-1]}}, exp_in[p*EXP_W+:EXP_W]});
      if (active[p] && (e_port > e_max)) begin
        e_max = e_port;
      end
    end
    c_min = (e_max - C_MIN_OFFSET < EXP_FLOOR) ? EXP_FLOOR : e_max - C_MIN_OFFSET;
  end

  reg [NP*EXP_W-1:0] exp_delay_reg[0:DELAY-1];
  reg [NP-1:0] active_delay_reg[0:DELAY-1];
  reg [E_W-1:0] c_min_delay_reg[0:DELAY-1];
  integer d;

  always @(posedge clk) begin
    exp_delay_reg[0] <= exp_in;
    active_delay_reg[0] <= active;
    c_min_delay_reg[0] <= c_min;
    for (d = 1; d < DELAY; d = d + 1) begin
      exp_delay_reg[d] <= exp_delay_reg[d-1];
      active_delay_reg[d] <= active_delay_reg[d-1];
      c_min_delay_reg[d] <= c_min_delay_reg[d-1];
    end
  end

  wire [NP*EXP_W-1:0] v_exp = exp_delay_reg[DELAY-1];
  wire [NP-1:0] v_active = active_delay_reg[DELAY-1];
  wire [E_W-1:0] v_c_min = c_min_delay_reg[DELAY-1];

  // bit length of the or of the one's complement magnitudes
  function automatic [LENGTH_W-1:0] bit_length;
    input [MAG_W-1:0] x;
    integer i;
    begin
      bit_length = {LENGTH_W{1'b0}};
      for (i = 0; i < MAG_W; i = i + 1) begin
        if (x[i]) begin
          bit_length = i[LENGTH_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  function automatic [MAG_W-1:0] magnitude;
    input [SUM_W-1:0] x;
    begin
      magnitude = x[SUM_W-1] ? ~x[MAG_W-1:0] : x[MAG_W-1:0];
    end
  endfunction

  // stage 1: the candidate c_0 = lambda_p + E_ap - 41 of every port that is
  // active and not zero, and the offset k - 1 - c = 23 - E_ap
  reg [NP*E_W-1:0] candidate_next;
  reg [NP*E_W-1:0] offset_next;
  reg [LENGTH_W-1:0] length;
  reg signed [E_W-1:0] e_wide;

  always @(*) begin
    for (p = 0; p < NP; p = p + 1) begin
      length =
          bit_length(magnitude(v_in[p*2*SUM_W+:SUM_W]) | magnitude(v_in[p*2*SUM_W+SUM_W+:SUM_W]));
      e_wide = $signed({{(E_W - EXP_W) {v_exp[p*EXP_W+EXP_W-1]}}, v_exp[p*EXP_W+:EXP_W]});
      // a port that is inactive or zero never wins against c_min
      if (v_active[p] && (length != {LENGTH_W{1'b0}})) begin
        candidate_next[p*E_W+:E_W] = e_wide + $signed({{(E_W - LENGTH_W) {1'b0}}, length}) -
            C0_OFFSET;
      end else begin
        candidate_next[p*E_W+:E_W] = EXP_FLOOR;
      end
      offset_next[p*E_W+:E_W] = K_OFFSET - e_wide;
    end
  end

  reg [NP*E_W-1:0] candidate_reg;
  reg [NP*E_W-1:0] offset_reg;
  reg [NP-1:0] active1_reg;
  reg [E_W-1:0] c_min1_reg;
  reg [NP*2*SUM_W-1:0] v1_reg;

  always @(posedge clk) begin
    candidate_reg <= candidate_next;
    offset_reg    <= offset_next;
    active1_reg   <= v_active;
    c_min1_reg    <= v_c_min;
    v1_reg        <= v_in;
  end

  // stage 2: c before the carry check, the largest of c_min and the
  // candidates, and the shift k - 1 of each port
  reg signed [E_W-1:0] c_low;
  reg signed [E_W-1:0] shift;
  reg [NP*SHIFT_W-1:0] shift_next;

  always @(*) begin
    c_low = $signed(c_min1_reg);
    for (p = 0; p < NP; p = p + 1) begin
      if ($signed(candidate_reg[p*E_W+:E_W]) > c_low) begin
        c_low = $signed(candidate_reg[p*E_W+:E_W]);
      end
    end
    for (p = 0; p < NP; p = p + 1) begin
      shift = c_low + $signed(offset_reg[p*E_W+:E_W]);
      // at or past the width only the sign is left; the shift of an inactive
      // port, whose output is zero, may wrap
      if (shift > SHIFT_MAX) begin
        shift_next[p*SHIFT_W+:SHIFT_W] = SHIFT_MAX[SHIFT_W-1:0];
      end else begin
        shift_next[p*SHIFT_W+:SHIFT_W] = shift[SHIFT_W-1:0];
      end
    end
  end

  reg [NP*SHIFT_W-1:0] shift_reg;
  reg [E_W-1:0] c_low_reg;
  reg [NP-1:0] active2_reg;
  reg [NP*2*SUM_W-1:0] v2_reg;

  always @(posedge clk) begin
    shift_reg   <= shift_next;
    c_low_reg   <= c_low;
    active2_reg <= active1_reg;
    v2_reg      <= v1_reg;
  end

  // stage 3: s = v >>> (k - 1), which fits S_W bits at the chosen exponent
  reg [NP*2*S_W-1:0] s_next;
  reg signed [SUM_W-1:0] shifted;
  integer part;

  always @(*) begin
    for (p = 0; p < NP; p = p + 1) begin
      for (part = 0; part < 2; part = part + 1) begin
        shifted = $signed(v2_reg[(p*2+part)*SUM_W+:SUM_W]) >>> shift_reg[p*SHIFT_W+:SHIFT_W];
        s_next[(p*2+part)*S_W+:S_W] = shifted[S_W-1:0];
      end
    end
  end

  reg [NP*2*S_W-1:0] s_reg;
  reg [E_W-1:0] c_out_reg;
  reg [NP-1:0] active3_reg;

  always @(posedge clk) begin
    s_reg       <= s_next;
    c_out_reg   <= c_low_reg;
    active3_reg <= active2_reg;
  end

  // last stage: one exponent higher when a rounding would reach 2^17, then
  // the rounding of every component
  reg carry;
  reg [S_W-1:0] s_value;
  reg [S_W-1:0] s_half;
  reg [S_W:0] round_low;
  reg [S_W-1:0] round_high;
  reg [NP*`MQR_RE_W-1:0] h_next;

  always @(*) begin
    carry = 1'b0;
    for (p = 0; p < NP; p = p + 1) begin
      for (part = 0; part < 2; part = part + 1) begin
        s_value = s_reg[(p*2+part)*S_W+:S_W];
        if (active3_reg[p] && ((s_value == S_TOP) || (s_value == S_BOTTOM))) begin
          carry = 1'b1;
        end
      end
    end
    for (p = 0; p < NP; p = p + 1) begin
      for (part = 0; part < 2; part = part + 1) begin
        s_value = s_reg[(p*2+part)*S_W+:S_W];
        s_half = {s_value[S_W-1], s_value[S_W-1:1]};
        round_low = {s_value[S_W-1], s_value} + {{S_W{1'b0}}, 1'b1};
        round_high = s_half + {{(S_W - 1) {1'b0}}, 1'b1};
        // inactive ports read stale estimates, so they are forced to zero here
        if (!active3_reg[p]) begin
          h_next[p*`MQR_RE_W+part*BIN_W+:BIN_W] = {BIN_W{1'b0}};
        end else if (carry) begin
          h_next[p*`MQR_RE_W+part*BIN_W+:BIN_W] = round_high[S_W-1:1];
        end else begin
          h_next[p*`MQR_RE_W+part*BIN_W+:BIN_W] = round_low[BIN_W:1];
        end
      end
    end
  end

  wire [E_W-1:0] c_out = c_out_reg + {{(E_W - 1) {1'b0}}, carry};

  assign h_out   = h_next;
  assign exp_out = c_out[EXP_W-1:0];

endmodule
