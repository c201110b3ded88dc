`include "mqr_defs.vh"

module mqr_ip_weights #(
    parameter integer COUNT  = 8,
    parameter integer X_W    = 27,
    parameter integer Y_W    = 26,
    parameter integer OUT_W  = 28,
    parameter integer COPIES = 1,
    parameter integer X_COPIES = 1,
    parameter integer Y_COPIES = 1,
    parameter integer FRAC_W = 24
) (
    input wire clk,
    input wire [2:0] enable,

    input wire [COUNT-1:0] used,
    input wire [X_COPIES*COUNT*X_W-1:0] x0,
    input wire [X_COPIES*COUNT*X_W-1:0] x1,
    input wire [Y_COPIES*COUNT*Y_W-1:0] y0,
    input wire [Y_COPIES*COUNT*Y_W-1:0] y1,

    output wire [COPIES*COUNT*OUT_W-1:0] a0,
    output wire [COPIES*COUNT*OUT_W-1:0] a1
);

  // a1 = (x1 * y1 + 2^23) >>> 24 and a0 = (x0 * y0 + 2^23 - 1) >>> 24; with
  // x0 = x1 and y0 + y1 = 2^24, a0 = x - a1 exactly. Each product is cut
  // into four pieces and each sum into parts below and above bit 27, so that
  // no carry runs over more than about 30 bits in a cycle
  localparam integer XL_W = (X_W + 1) / 2;
  localparam integer XH_W = X_W - XL_W;
  localparam integer YL_W = (Y_W + 1) / 2;
  localparam integer YH_W = Y_W - YL_W;
  localparam integer SPLIT = XL_W + YL_W;
  localparam integer LL_W = XL_W + YL_W;
  localparam integer LH_W = XL_W + 1 + YH_W;
  localparam integer HL_W = XH_W + YL_W + 1;
  localparam integer HH_W = XH_W + YH_W;
  localparam integer LOW_W = SPLIT + 2;
  localparam integer HIGH_W = X_W + Y_W - SPLIT + 1;
  localparam integer PIECES_W = LL_W + LH_W + HL_W + HH_W;
  localparam integer WIDE_W = 64;
  localparam integer ROUND_SHIFT = SPLIT - FRAC_W;
  localparam [LOW_W-1:0] HALF = {{(LOW_W - FRAC_W) {1'b0}}, 1'b1, {(FRAC_W - 1) {1'b0}}};
  localparam [LOW_W-1:0] HALF_DOWN = HALF - 1'b1;
  localparam integer X_SECOND = X_COPIES - 1;
  localparam integer Y_SECOND = Y_COPIES - 1;

  integer n;
  integer c;

  // four pieces of x * y, low pieces unsigned. where an operand comes in two
  // copies, its first copy meets the low half of the other operand and its
  // second the high half, so that a bit of the copy drives a single piece
  function automatic [PIECES_W-1:0] pieces;
    input [X_W-1:0] x_first;
    input [X_W-1:0] x_second;
    input [Y_W-1:0] y_first;
    input [Y_W-1:0] y_second;
    reg [LL_W-1:0] ll;
    reg signed [LH_W-1:0] lh;
    reg signed [HL_W-1:0] hl;
    reg signed [HH_W-1:0] hh;
    begin
      ll = x_first[XL_W-1:0] * y_first[YL_W-1:0];
      lh = $signed({1'b0, x_second[XL_W-1:0]}) * $signed(y_first[Y_W-1:YL_W]);
      hl = $signed(x_first[X_W-1:XL_W]) * $signed({1'b0, y_second[YL_W-1:0]});
      hh = $signed(x_second[X_W-1:XL_W]) * $signed(y_second[Y_W-1:YL_W]);
      pieces = {hh, hl, lh, ll};
    end
  endfunction

  // the part of the sum below bit SPLIT, with the rounding constant, and the
  // part above it; x * y + r = high * 2^SPLIT + low
  function automatic [LOW_W+HIGH_W-1:0] parts;
    input [PIECES_W-1:0] p;
    input [LOW_W-1:0] r;
    reg [LL_W-1:0] ll;
    reg signed [LH_W-1:0] lh;
    reg signed [HL_W-1:0] hl;
    reg signed [HH_W-1:0] hh;
    reg [LOW_W-1:0] low;
    reg [HIGH_W-1:0] high;
    reg signed [WIDE_W-1:0] lh_wide;
    reg signed [WIDE_W-1:0] hl_wide;
    reg signed [WIDE_W-1:0] hh_wide;
    begin
      {hh, hl, lh, ll} = p;
      low = {{(LOW_W - LL_W) {1'b0}}, ll} +
          {{(LOW_W - SPLIT) {1'b0}}, lh[XL_W-1:0], {YL_W{1'b0}}} +
          {{(LOW_W - SPLIT) {1'b0}}, hl[YL_W-1:0], {XL_W{1'b0}}} + r;
      lh_wide = {{(WIDE_W - LH_W) {lh[LH_W-1]}}, lh};
      hl_wide = {{(WIDE_W - HL_W) {hl[HL_W-1]}}, hl};
      hh_wide = {{(WIDE_W - HH_W) {hh[HH_W-1]}}, hh};
      lh_wide = lh_wide >>> XL_W;
      hl_wide = hl_wide >>> YL_W;
      high = lh_wide[HIGH_W-1:0] + hl_wide[HIGH_W-1:0] + hh_wide[HIGH_W-1:0];
      parts = {high, low};
    end
  endfunction

  // stage 1: pieces
  reg [COUNT*PIECES_W-1:0] pieces0_next;
  reg [COUNT*PIECES_W-1:0] pieces1_next;
  reg [COUNT*PIECES_W-1:0] pieces0_reg;
  reg [COUNT*PIECES_W-1:0] pieces1_reg;
  reg [COUNT-1:0] used1_reg;

  always @(*) begin
    for (n = 0; n < COUNT; n = n + 1) begin
      pieces0_next[n*PIECES_W+:PIECES_W] = pieces(
        x0[n*X_W+:X_W],
        x0[(X_SECOND*COUNT+n)*X_W+:X_W],
        y0[n*Y_W+:Y_W],
        y0[(Y_SECOND*COUNT+n)*Y_W+:Y_W]
      );
      pieces1_next[n*PIECES_W+:PIECES_W] = pieces(
        x1[n*X_W+:X_W],
        x1[(X_SECOND*COUNT+n)*X_W+:X_W],
        y1[n*Y_W+:Y_W],
        y1[(Y_SECOND*COUNT+n)*Y_W+:Y_W]
      );
    end
  end

  always @(posedge clk) begin
    if (enable[0]) begin
      pieces0_reg <= pieces0_next;
      pieces1_reg <= pieces1_next;
      used1_reg   <= used;
    end
  end

  // stage 2: low and high parts
  reg [COUNT*(LOW_W+HIGH_W)-1:0] parts0_next;
  reg [COUNT*(LOW_W+HIGH_W)-1:0] parts1_next;
  reg [COUNT*(LOW_W+HIGH_W)-1:0] parts0_reg;
  reg [COUNT*(LOW_W+HIGH_W)-1:0] parts1_reg;
  reg [COUNT-1:0] used2_reg;

  always @(*) begin
    for (n = 0; n < COUNT; n = n + 1) begin
      parts0_next[n*(LOW_W+HIGH_W)+:LOW_W+HIGH_W] =
          parts(pieces0_reg[n*PIECES_W+:PIECES_W], HALF_DOWN);
      parts1_next[n*(LOW_W+HIGH_W)+:LOW_W+HIGH_W] = parts(pieces1_reg[n*PIECES_W+:PIECES_W], HALF);
    end
  end

  always @(posedge clk) begin
    if (enable[1]) begin
      parts0_reg <= parts0_next;
      parts1_reg <= parts1_next;
      used2_reg  <= used1_reg;
    end
  end

  // stage 3: (high * 2^SPLIT + low) >>> FRAC_W, zero for an unused entry
  reg [COUNT*OUT_W-1:0] a0_next;
  reg [COUNT*OUT_W-1:0] a1_next;
  reg signed [HIGH_W-1:0] high;
  reg [LOW_W-1:0] low;
  reg signed [WIDE_W-1:0] high_wide;
  reg [OUT_W-1:0] sum;

  always @(*) begin
    for (n = 0; n < COUNT; n = n + 1) begin
      {high, low} = parts0_reg[n*(LOW_W+HIGH_W)+:LOW_W+HIGH_W];
      high_wide = {{(WIDE_W - HIGH_W) {high[HIGH_W-1]}}, high};
      high_wide = high_wide <<< ROUND_SHIFT;
      sum = high_wide[OUT_W-1:0] + {{(OUT_W - LOW_W + FRAC_W) {1'b0}}, low[LOW_W-1:FRAC_W]};
      a0_next[n*OUT_W+:OUT_W] = used2_reg[n] ? sum : {OUT_W{1'b0}};
      {high, low} = parts1_reg[n*(LOW_W+HIGH_W)+:LOW_W+HIGH_W];
      high_wide = {{(WIDE_W - HIGH_W) {high[HIGH_W-1]}}, high};
      high_wide = high_wide <<< ROUND_SHIFT;
      sum = high_wide[OUT_W-1:0] + {{(OUT_W - LOW_W + FRAC_W) {1'b0}}, low[LOW_W-1:FRAC_W]};
      a1_next[n*OUT_W+:OUT_W] = used2_reg[n] ? sum : {OUT_W{1'b0}};
    end
  end

  // one copy per group of readers; keep stops synthesis from joining them
  (* keep *)
  reg [COPIES*COUNT*OUT_W-1:0] a0_reg;
  (* keep *)
  reg [COPIES*COUNT*OUT_W-1:0] a1_reg;

  always @(posedge clk) begin
    if (enable[2]) begin
      for (c = 0; c < COPIES; c = c + 1) begin
        a0_reg[c*COUNT*OUT_W+:COUNT*OUT_W] <= a0_next;
        a1_reg[c*COUNT*OUT_W+:COUNT*OUT_W] <= a1_next;
      end
    end
  end

  assign a0 = a0_reg;
  assign a1 = a1_reg;

endmodule
