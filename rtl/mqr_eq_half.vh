// numerator n moved by NPRIME_W - s bits into a HALF_W-bit word at twice the
// target scale, saturated, then rounded to NPRIME_W bits; the includer
// declares HALF_IN_W (the width of n), HALF_W and NPRIME_W as localparams
localparam signed [9:0] HALF_POINT = NPRIME_W[9:0];
localparam signed [9:0] HALF_LEFT_MAX = HALF_W[9:0];
localparam signed [63:0] HALF_MAX = (64'sd1 <<< (HALF_W - 1)) - 64'sd1;
localparam signed [63:0] HALF_MIN = -(64'sd1 <<< (HALF_W - 1));

function automatic [HALF_W-1:0] scale_half;
  input signed [HALF_IN_W-1:0] n;
  input signed [9:0] s;
  reg signed [63:0] wide;
  reg signed [63:0] moved;
  reg signed [ 9:0] amount;
  begin
    wide = {{(64 - HALF_IN_W) {n[HALF_IN_W-1]}}, n};
    if (s >= HALF_POINT) begin
      amount = s - HALF_POINT;
      moved  = (amount > 10'sd63) ? (wide >>> 63) : (wide >>> amount[5:0]);
    end else begin
      amount = HALF_POINT - s;
      if (amount > HALF_LEFT_MAX) begin
        moved = (n == {HALF_IN_W{1'b0}}) ? 64'sd0 : (n[HALF_IN_W-1] ? HALF_MIN - 64'sd1 : HALF_MAX + 64'sd1);
      end else begin
        moved = wide <<< amount[5:0];
      end
    end
    if (moved > HALF_MAX) begin
      scale_half = HALF_MAX[HALF_W-1:0];
    end else if (moved < HALF_MIN) begin
      scale_half = HALF_MIN[HALF_W-1:0];
    end else begin
      scale_half = moved[HALF_W-1:0];
    end
  end
endfunction

function automatic [NPRIME_W-1:0] round_half;
  input signed [HALF_W-1:0] half;
  reg signed [HALF_W:0] rounded;
  begin
    rounded = ($signed({half[HALF_W-1], half}) + $signed({{HALF_W{1'b0}}, 1'b1})) >>> 1;
    if (rounded > $signed({3'b000, {(NPRIME_W - 1) {1'b1}}})) begin
      round_half = {1'b0, {(NPRIME_W - 1) {1'b1}}};
    end else begin
      round_half = rounded[NPRIME_W-1:0];
    end
  end
endfunction
