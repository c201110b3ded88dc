`include "mqr_defs.vh"

// sums, rounding, quarter turn, shift choice and saturation of the ramp
// removal (RE buffer, section Ramp removal, steps 1 to 5), formed from the
// exact products in the order the specification gives them
module mqr_rb_ramp_checker #(
    parameter int SUM_W = 52,
    parameter int TABLE_FRAC = 26
) (
    input logic                              clk,
    input logic        [                1:0] mult_quadrant_reg,
    input logic signed [        SUM_W-2:0] mult_ic_reg,
    input logic signed [        SUM_W-2:0] mult_qs_reg,
    input logic signed [        SUM_W-2:0] mult_is_reg,
    input logic signed [        SUM_W-2:0] mult_qc_reg,
    input logic        [  `MQR_EST_RE_W-1:0] m_crs_data_reg,
    input logic        [`MQR_RE_STORE_W-1:0] m_store_data_reg
);

  localparam int WIDE = SUM_W + 2;
  localparam int CRS_W = `MQR_EST_W;
  localparam int MANT_W = `MQR_BIN_W;
  localparam int SHIFTS = 7;
  localparam int LAST = SHIFTS - 1;
  localparam int SHIFT_W = `MQR_RE_SHIFT_W;
  localparam logic signed [WIDE-1:0] MANT_MAX = (WIDE'(1) <<< (MANT_W - 1)) - 1;
  localparam logic signed [WIDE-1:0] MANT_MIN = -(WIDE'(1) <<< (MANT_W - 1));
  localparam logic signed [WIDE-1:0] CRS_MAX = (WIDE'(1) <<< (CRS_W - 1)) - 1;
  localparam logic signed [WIDE-1:0] CRS_MIN = -(WIDE'(1) <<< (CRS_W - 1));

  function automatic logic signed [WIDE-1:0] round_to(input logic signed [SUM_W-1:0] value, input int shift);
    logic signed [WIDE-1:0] wide;
    wide = WIDE'(value);
    return (wide + (WIDE'(1) <<< (TABLE_FRAC - 1 + shift))) >>> (TABLE_FRAC + shift);
  endfunction

  function automatic logic signed [WIDE-1:0] saturate(
      input logic signed [WIDE-1:0] value, input logic signed [WIDE-1:0] low, input logic signed [WIDE-1:0] high);
    return (value > high) ? high : (value < low) ? low : value;
  endfunction

  // step 1, one cycle behind the products as in the unit
  logic [1:0] sum_quadrant_reg;
  logic signed [SUM_W-1:0] sum_u_reg;
  logic signed [SUM_W-1:0] sum_v_reg;

  always_ff @(posedge clk) begin
    sum_quadrant_reg <= mult_quadrant_reg;
    sum_u_reg <= SUM_W'(mult_ic_reg) - SUM_W'(mult_qs_reg);
    sum_v_reg <= SUM_W'(mult_is_reg) + SUM_W'(mult_qc_reg);
  end

  logic signed [WIDE-1:0] turn_i[SHIFTS];
  logic signed [WIDE-1:0] turn_q[SHIFTS];
  logic [SHIFT_W-1:0] want_shift;
  logic [`MQR_EST_RE_W-1:0] want_crs;
  logic [`MQR_RE_STORE_W-1:0] want_store;
  logic signed [WIDE-1:0] want_i;
  logic signed [WIDE-1:0] want_q;
  logic signed [WIDE-1:0] crs_i;
  logic signed [WIDE-1:0] crs_q;
  logic [SHIFTS-1:0] fit;

  always_comb begin
    for (int s = 0; s < SHIFTS; s++) begin
      logic signed [WIDE-1:0] u;
      logic signed [WIDE-1:0] v;
      u = round_to(sum_u_reg, s);
      v = round_to(sum_v_reg, s);
      case (sum_quadrant_reg)
        2'd0: begin
          turn_i[s] = u;
          turn_q[s] = v;
        end
        2'd1: begin
          turn_i[s] = -v;
          turn_q[s] = u;
        end
        2'd2: begin
          turn_i[s] = -u;
          turn_q[s] = -v;
        end
        default: begin
          turn_i[s] = v;
          turn_q[s] = -u;
        end
      endcase
      fit[s] = turn_i[s] >= MANT_MIN && turn_i[s] <= MANT_MAX && turn_q[s] >= MANT_MIN && turn_q[s] <= MANT_MAX;
    end
    want_shift = SHIFT_W'(LAST);
    for (int s = LAST - 1; s >= 0; s--) if (fit[s]) want_shift = SHIFT_W'(s);
    want_i = saturate(turn_i[want_shift], MANT_MIN, MANT_MAX);
    want_q = saturate(turn_q[want_shift], MANT_MIN, MANT_MAX);
    want_store = {want_shift, want_q[MANT_W-1:0], want_i[MANT_W-1:0]};
    crs_i = saturate(turn_i[0], CRS_MIN, CRS_MAX);
    crs_q = saturate(turn_q[0], CRS_MIN, CRS_MAX);
    want_crs = {crs_q[CRS_W-1:0], crs_i[CRS_W-1:0]};
  end

  // cycles since the start, up to the four stages that lead to the sums, because a
  // two-state run starts the stages from random values
  logic [2:0] loaded = 3'd0;
  always_ff @(posedge clk) if (loaded != 3'd4) loaded <= loaded + 3'd1;

  // the outputs of one cycle against the sums of the cycle before
  wire primed = loaded >= 3'd2;
  logic [`MQR_EST_RE_W-1:0] want_crs_reg;
  logic [`MQR_RE_STORE_W-1:0] want_store_reg;
  logic [LAST-1:0] smaller_fit_reg;
  logic known_reg;

  always_ff @(posedge clk) begin
    want_crs_reg <= want_crs;
    want_store_reg <= want_store;
    smaller_fit_reg <= fit[LAST-1:0];
`ifdef FORMAL
    known_reg <= 1'b1;
`else
    known_reg <= !$isunknown({sum_quadrant_reg, sum_u_reg, sum_v_reg});
`endif
  end

  // a 24-bit bin times table entries of at most 2^26 keeps each sum below 2^50
  localparam logic signed [SUM_W-1:0] SUM_BOUND = SUM_W'(1) <<< (`MQR_FFT_BIN_W + TABLE_FRAC);
  wire sums_bounded = sum_u_reg < SUM_BOUND && sum_u_reg > -SUM_BOUND && sum_v_reg < SUM_BOUND &&
      sum_v_reg > -SUM_BOUND;

`ifdef FORMAL
  m_sums_bounded :
  assume property (@(posedge clk) sums_bounded);
`else
  sums_in_range :
  assert property (@(posedge clk) loaded != 3'd4 || $isunknown({sum_u_reg, sum_v_reg}) || sums_bounded);
`endif

  wire [SHIFT_W-1:0] stored_shift = m_store_data_reg[`MQR_RE_W+:SHIFT_W];
  wire check = primed && known_reg;

  // a stored shift below the last fits both parts, and no smaller shift does
  wire [LAST-1:0] below_stored = (LAST'(1) << stored_shift) - LAST'(1);
  shift_smallest :
  assert property (@(posedge clk) !check || (int'(stored_shift) <= LAST &&
      (int'(stored_shift) == LAST || smaller_fit_reg[stored_shift]) && !(|(smaller_fit_reg & below_stored))));
  store_word :
  assert property (@(posedge clk) !check || m_store_data_reg == want_store_reg);
  crs_word :
  assert property (@(posedge clk) !check || m_crs_data_reg == want_crs_reg);

endmodule

bind mqr_rb_ramp mqr_rb_ramp_checker #(
    .SUM_W     (SUM_W),
    .TABLE_FRAC(TABLE_FRAC)
) u_ramp_checker (
    .clk             (clk),
    .mult_quadrant_reg(mult_quadrant_reg),
    .mult_ic_reg      (mult_ic_reg),
    .mult_qs_reg      (mult_qs_reg),
    .mult_is_reg      (mult_is_reg),
    .mult_qc_reg      (mult_qc_reg),
    .m_crs_data_reg  (m_crs_data_reg),
    .m_store_data_reg(m_store_data_reg)
);
