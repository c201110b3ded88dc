`include "mqr_defs.vh"

module mqr_rb_ramp (
    input wire clk,

    input wire [2*`MQR_FFT_BIN_W-1:0] s_data,
    input wire [  `MQR_BIN_IDX_W-1:0] s_phase,

    output reg [  `MQR_EST_RE_W-1:0] m_crs_data_reg,
    output reg [`MQR_RE_STORE_W-1:0] m_store_data_reg
);

  localparam integer W = `MQR_FFT_BIN_W;
  localparam integer TABLE_W = 18;
  localparam integer TABLE_FRAC = 16;
  localparam integer CRS_W = `MQR_EST_W;
  localparam integer MANT_W = `MQR_BIN_W;
  localparam integer SHIFT_W = `MQR_RE_SHIFT_W;
  localparam integer PROD_W = W + TABLE_W;
  localparam integer SUM_W = PROD_W + 1;

  // table lookup
  wire signed [TABLE_W-1:0] cos_value;
  wire signed [TABLE_W-1:0] sin_value;
  reg [1:0] look_quadrant_reg;
  reg signed [W-1:0] look_i_reg;
  reg signed [W-1:0] look_q_reg;

  mqr_rb_ramp_table u_table (
      .clk      (clk),
      .en       (1'b1),
      .index    (s_phase[8:0]),
      .cos_value(cos_value),
      .sin_value(sin_value)
  );

  always @(posedge clk) begin
    look_quadrant_reg <= s_phase[10:9];
    look_i_reg        <= s_data[0+:W];
    look_q_reg        <= s_data[W+:W];
  end

  // partial products, the table value split at bit 7
  localparam integer LOW_W = 7;
  localparam integer PART_W = W + TABLE_W - LOW_W;

  wire signed [TABLE_W-LOW_W:0] cos_high = {1'b0, cos_value[TABLE_W-1:LOW_W]};
  wire signed [LOW_W:0] cos_low = {1'b0, cos_value[LOW_W-1:0]};
  wire signed [TABLE_W-LOW_W:0] sin_high = {1'b0, sin_value[TABLE_W-1:LOW_W]};
  wire signed [LOW_W:0] sin_low = {1'b0, sin_value[LOW_W-1:0]};

  reg [1:0] part_quadrant_reg;
  reg signed [PART_W-1:0] part_ic_high_reg;
  reg signed [PART_W-1:0] part_ic_low_reg;
  reg signed [PART_W-1:0] part_qs_high_reg;
  reg signed [PART_W-1:0] part_qs_low_reg;
  reg signed [PART_W-1:0] part_is_high_reg;
  reg signed [PART_W-1:0] part_is_low_reg;
  reg signed [PART_W-1:0] part_qc_high_reg;
  reg signed [PART_W-1:0] part_qc_low_reg;

  always @(posedge clk) begin
    part_quadrant_reg <= look_quadrant_reg;
    part_ic_high_reg  <= look_i_reg * cos_high;
    part_ic_low_reg   <= look_i_reg * cos_low;
    part_qs_high_reg  <= look_q_reg * sin_high;
    part_qs_low_reg   <= look_q_reg * sin_low;
    part_is_high_reg  <= look_i_reg * sin_high;
    part_is_low_reg   <= look_i_reg * sin_low;
    part_qc_high_reg  <= look_q_reg * cos_high;
    part_qc_low_reg   <= look_q_reg * cos_low;
  end

  // products
  function signed [PROD_W-1:0] join_parts;
    input signed [PART_W-1:0] high;
    input signed [PART_W-1:0] low;
    begin
      join_parts = {high[PROD_W-LOW_W-1:0], {LOW_W{1'b0}}} + {{(PROD_W - PART_W) {low[PART_W-1]}}, low};
    end
  endfunction

  reg [1:0] mult_quadrant_reg;
  reg signed [PROD_W-1:0] mult_ic_reg;
  reg signed [PROD_W-1:0] mult_qs_reg;
  reg signed [PROD_W-1:0] mult_is_reg;
  reg signed [PROD_W-1:0] mult_qc_reg;

  always @(posedge clk) begin
    mult_quadrant_reg <= part_quadrant_reg;
    mult_ic_reg       <= join_parts(part_ic_high_reg, part_ic_low_reg);
    mult_qs_reg       <= join_parts(part_qs_high_reg, part_qs_low_reg);
    mult_is_reg       <= join_parts(part_is_high_reg, part_is_low_reg);
    mult_qc_reg       <= join_parts(part_qc_high_reg, part_qc_low_reg);
  end

  // sums and quarter turns
  // a turn negates by inverting the bits, because the rounding of ~t is exactly the negated rounding of t.
  // the turn is registered with the sums, because its select fans out to every bit of the three roundings
  wire signed [SUM_W-1:0] sum_u = {mult_ic_reg[PROD_W-1], mult_ic_reg} - {mult_qs_reg[PROD_W-1], mult_qs_reg};
  wire signed [SUM_W-1:0] sum_v = {mult_is_reg[PROD_W-1], mult_is_reg} + {mult_qc_reg[PROD_W-1], mult_qc_reg};
  reg signed [SUM_W-1:0] turn_i_next;
  reg signed [SUM_W-1:0] turn_q_next;
  reg signed [SUM_W-1:0] turn_i_reg;
  reg signed [SUM_W-1:0] turn_q_reg;

  always @(*) begin
    case (mult_quadrant_reg)
      2'd0: begin
        turn_i_next = sum_u;
        turn_q_next = sum_v;
      end
      2'd1: begin
        turn_i_next = ~sum_v;
        turn_q_next = sum_u;
      end
      2'd2: begin
        turn_i_next = ~sum_u;
        turn_q_next = ~sum_v;
      end
      default: begin
        turn_i_next = sum_v;
        turn_q_next = ~sum_u;
      end
    endcase
  end

  always @(posedge clk) begin
    turn_i_reg <= turn_i_next;
    turn_q_reg <= turn_q_next;
  end

  // rounding at shifts 0, 1 and 2
  localparam integer FRAC0 = TABLE_FRAC;
  localparam integer FRAC1 = TABLE_FRAC + 1;
  localparam integer FRAC2 = TABLE_FRAC + 2;
  localparam integer CAND0_W = SUM_W - FRAC0;
  localparam integer CAND1_W = SUM_W - FRAC1;
  localparam integer CAND2_W = SUM_W - FRAC2;
  localparam signed [SUM_W-1:0] HALF0 = 1 <<< (FRAC0 - 1);
  localparam signed [SUM_W-1:0] HALF1 = 1 <<< (FRAC1 - 1);
  localparam signed [SUM_W-1:0] HALF2 = 1 <<< (FRAC2 - 1);

  wire signed [SUM_W-1:0] round0_i_sum = turn_i_reg + HALF0;
  wire signed [SUM_W-1:0] round0_q_sum = turn_q_reg + HALF0;
  wire signed [SUM_W-1:0] round1_i_sum = turn_i_reg + HALF1;
  wire signed [SUM_W-1:0] round1_q_sum = turn_q_reg + HALF1;
  wire signed [SUM_W-1:0] round2_i_sum = turn_i_reg + HALF2;
  wire signed [SUM_W-1:0] round2_q_sum = turn_q_reg + HALF2;
  wire signed [CAND0_W-1:0] cand0_i = round0_i_sum[SUM_W-1:FRAC0];
  wire signed [CAND0_W-1:0] cand0_q = round0_q_sum[SUM_W-1:FRAC0];
  wire signed [CAND1_W-1:0] cand1_i = round1_i_sum[SUM_W-1:FRAC1];
  wire signed [CAND1_W-1:0] cand1_q = round1_q_sum[SUM_W-1:FRAC1];
  wire signed [CAND2_W-1:0] cand2_i = round2_i_sum[SUM_W-1:FRAC2];
  wire signed [CAND2_W-1:0] cand2_q = round2_q_sum[SUM_W-1:FRAC2];

  // a value fits a word when its bits from the word's sign bit up are all equal
  wire [CAND0_W-CRS_W:0] crs_top_i = cand0_i[CAND0_W-1:CRS_W-1];
  wire [CAND0_W-CRS_W:0] crs_top_q = cand0_q[CAND0_W-1:CRS_W-1];
  wire [CAND0_W-MANT_W:0] top0_i = cand0_i[CAND0_W-1:MANT_W-1];
  wire [CAND0_W-MANT_W:0] top0_q = cand0_q[CAND0_W-1:MANT_W-1];
  wire [CAND1_W-MANT_W:0] top1_i = cand1_i[CAND1_W-1:MANT_W-1];
  wire [CAND1_W-MANT_W:0] top1_q = cand1_q[CAND1_W-1:MANT_W-1];
  wire [CAND2_W-MANT_W:0] top2_i = cand2_i[CAND2_W-1:MANT_W-1];
  wire [CAND2_W-MANT_W:0] top2_q = cand2_q[CAND2_W-1:MANT_W-1];

  wire crs_fit_i = (&crs_top_i) || !(|crs_top_i);
  wire crs_fit_q = (&crs_top_q) || !(|crs_top_q);
  wire fit0 = ((&top0_i) || !(|top0_i)) && ((&top0_q) || !(|top0_q));
  wire fit1 = ((&top1_i) || !(|top1_i)) && ((&top1_q) || !(|top1_q));
  wire fit2_i = (&top2_i) || !(|top2_i);
  wire fit2_q = (&top2_q) || !(|top2_q);

  // saturation
  localparam [CRS_W-1:0] CRS_MAX = {1'b0, {(CRS_W - 1) {1'b1}}};
  localparam [CRS_W-1:0] CRS_MIN = {1'b1, {(CRS_W - 1) {1'b0}}};
  localparam [MANT_W-1:0] MANT_MAX = {1'b0, {(MANT_W - 1) {1'b1}}};
  localparam [MANT_W-1:0] MANT_MIN = {1'b1, {(MANT_W - 1) {1'b0}}};

  wire [CRS_W-1:0] crs_i = crs_fit_i ? cand0_i[CRS_W-1:0] : (cand0_i[CAND0_W-1] ? CRS_MIN : CRS_MAX);
  wire [CRS_W-1:0] crs_q = crs_fit_q ? cand0_q[CRS_W-1:0] : (cand0_q[CAND0_W-1] ? CRS_MIN : CRS_MAX);
  wire [MANT_W-1:0] sat2_i = fit2_i ? cand2_i[MANT_W-1:0] : (cand2_i[CAND2_W-1] ? MANT_MIN : MANT_MAX);
  wire [MANT_W-1:0] sat2_q = fit2_q ? cand2_q[MANT_W-1:0] : (cand2_q[CAND2_W-1] ? MANT_MIN : MANT_MAX);

  // smallest shift that fits
  wire [SHIFT_W-1:0] shift = fit0 ? 2'd0 : fit1 ? 2'd1 : 2'd2;
  wire [MANT_W-1:0] mant_i = fit0 ? cand0_i[MANT_W-1:0] : fit1 ? cand1_i[MANT_W-1:0] : sat2_i;
  wire [MANT_W-1:0] mant_q = fit0 ? cand0_q[MANT_W-1:0] : fit1 ? cand1_q[MANT_W-1:0] : sat2_q;

  always @(posedge clk) begin
    m_crs_data_reg   <= {crs_q, crs_i};
    m_store_data_reg <= {shift, mant_q, mant_i};
  end

endmodule
