`include "mqr_defs.vh"

module mqr_rb_ramp (
    input wire clk,

    input wire [2*`MQR_FFT_BIN_W-1:0] s_data,
    input wire [  `MQR_BIN_IDX_W-1:0] s_phase,

    output reg [  `MQR_EST_RE_W-1:0] m_crs_data_reg,
    output reg [`MQR_RE_STORE_W-1:0] m_store_data_reg
);

  localparam integer W = `MQR_FFT_BIN_W;
  localparam integer TABLE_FRAC = 26;
  localparam integer TABLE_W = TABLE_FRAC + 1;
  localparam integer CRS_W = `MQR_EST_W;
  localparam integer MANT_W = `MQR_BIN_W;
  localparam integer SHIFT_W = `MQR_RE_SHIFT_W;
  localparam integer SHIFTS = 7;
  localparam integer PROD_W = W + TABLE_W;
  localparam integer SUM_W = PROD_W + 1;

  // table lookup
  wire [TABLE_W-1:0] cos_value;
  wire [TABLE_W-1:0] sin_value;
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

  // partial products of the bin part in two halves and the table value in three pieces of 9 bits
  localparam integer PIECE_W = 9;
  localparam integer PIECES = 3;
  localparam integer DATA_LOW_W = W / 2;
  localparam integer DATA_HIGH_W = W - DATA_LOW_W;
  localparam integer HIGH_PART_W = DATA_HIGH_W + PIECE_W + 1;
  localparam integer LOW_PART_W = DATA_LOW_W + PIECE_W + 2;
  // products in the order ic, qs, is, qc
  localparam integer PRODUCTS = 4;

  wire signed [2*W-1:0] data_operands = {look_q_reg, look_i_reg};
  wire [2*TABLE_W-1:0] table_operands = {sin_value, cos_value};

  reg [1:0] part_quadrant_reg;
  reg [1:0] mult_quadrant_reg;
  reg signed [PROD_W-1:0] mult_ic_reg;
  reg signed [PROD_W-1:0] mult_qs_reg;
  reg signed [PROD_W-1:0] mult_is_reg;
  reg signed [PROD_W-1:0] mult_qc_reg;
  wire [PRODUCTS*PROD_W-1:0] mult_next;

  always @(posedge clk) begin
    part_quadrant_reg <= look_quadrant_reg;
  end

  genvar p;
  genvar n;
  generate
    for (p = 0; p < PRODUCTS; p = p + 1) begin : g_product
      localparam integer DATA_SEL = p % 2;
      localparam integer TABLE_SEL = (p == 0 || p == 3) ? 0 : 1;
      wire signed [W-1:0] data_value = data_operands[DATA_SEL*W+:W];
      wire [TABLE_W-1:0] table_value = table_operands[TABLE_SEL*TABLE_W+:TABLE_W];
      wire signed [DATA_HIGH_W-1:0] data_high = data_value[W-1:DATA_LOW_W];
      wire signed [DATA_LOW_W:0] data_low = {1'b0, data_value[DATA_LOW_W-1:0]};
      wire signed [PROD_W-1:0] joined[0:2*PIECES];

      assign joined[0] = {PROD_W{1'b0}};

      for (n = 0; n < PIECES; n = n + 1) begin : g_piece
        wire signed [PIECE_W:0] piece = {1'b0, table_value[n*PIECE_W+:PIECE_W]};
        reg signed [HIGH_PART_W-1:0] part_high_reg;
        reg signed [LOW_PART_W-1:0] part_low_reg;
        wire signed [PROD_W-1:0] high_wide = {
          {(PROD_W - HIGH_PART_W) {part_high_reg[HIGH_PART_W-1]}}, part_high_reg
        };
        wire signed [PROD_W-1:0] low_wide = {
          {(PROD_W - LOW_PART_W) {part_low_reg[LOW_PART_W-1]}}, part_low_reg
        };

        always @(posedge clk) begin
          part_high_reg <= data_high * piece;
          part_low_reg  <= data_low * piece;
        end

        assign joined[2*n+1] = joined[2*n] + (low_wide <<< (n * PIECE_W));
        assign joined[2*n+2] = joined[2*n+1] + (high_wide <<< (n * PIECE_W + DATA_LOW_W));
      end

      assign mult_next[p*PROD_W+:PROD_W] = joined[2*PIECES];
    end
  endgenerate

  always @(posedge clk) begin
    mult_quadrant_reg <= part_quadrant_reg;
    mult_ic_reg       <= mult_next[0*PROD_W+:PROD_W];
    mult_qs_reg       <= mult_next[1*PROD_W+:PROD_W];
    mult_is_reg       <= mult_next[2*PROD_W+:PROD_W];
    mult_qc_reg       <= mult_next[3*PROD_W+:PROD_W];
  end

  // sums and quarter turns
  // a turn negates by inverting the bits, because the rounding of ~t is exactly the negated rounding of t.
  // the turn is registered with the sums, because its select fans out to every bit of the seven roundings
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

  // rounding at shifts 0 to 6
  localparam integer CAND_W = SUM_W - TABLE_FRAC;

  wire [SHIFTS*CAND_W-1:0] cand_i;
  wire [SHIFTS*CAND_W-1:0] cand_q;
  wire [SHIFTS-1:0] fit;

  // a value fits a word when its bits from the word's sign bit up are all equal
  function fits_mant;
    input [CAND_W-1:0] value;
    reg [CAND_W-MANT_W:0] top;
    begin
      top = value[CAND_W-1:MANT_W-1];
      fits_mant = (&top) || !(|top);
    end
  endfunction

  genvar s;
  generate
    for (s = 0; s < SHIFTS; s = s + 1) begin : g_round
      localparam integer FRAC = TABLE_FRAC + s;
      wire signed [SUM_W-1:0] shifted_i = turn_i_reg >>> FRAC;
      wire signed [SUM_W-1:0] shifted_q = turn_q_reg >>> FRAC;

      assign cand_i[s*CAND_W+:CAND_W] = shifted_i[CAND_W-1:0] + {{(CAND_W - 1) {1'b0}}, turn_i_reg[FRAC-1]};
      assign cand_q[s*CAND_W+:CAND_W] = shifted_q[CAND_W-1:0] + {{(CAND_W - 1) {1'b0}}, turn_q_reg[FRAC-1]};
      assign fit[s] = fits_mant(cand_i[s*CAND_W+:CAND_W]) && fits_mant(cand_q[s*CAND_W+:CAND_W]);
    end
  endgenerate

  // saturation
  localparam [CRS_W-1:0] CRS_MAX = {1'b0, {(CRS_W - 1) {1'b1}}};
  localparam [CRS_W-1:0] CRS_MIN = {1'b1, {(CRS_W - 1) {1'b0}}};
  localparam [MANT_W-1:0] MANT_MAX = {1'b0, {(MANT_W - 1) {1'b1}}};
  localparam [MANT_W-1:0] MANT_MIN = {1'b1, {(MANT_W - 1) {1'b0}}};
  localparam integer LAST = SHIFTS - 1;

  wire [CAND_W-1:0] cand0_i = cand_i[0+:CAND_W];
  wire [CAND_W-1:0] cand0_q = cand_q[0+:CAND_W];
  wire [CAND_W-1:0] cand_last_i = cand_i[LAST*CAND_W+:CAND_W];
  wire [CAND_W-1:0] cand_last_q = cand_q[LAST*CAND_W+:CAND_W];
  wire [CAND_W-CRS_W:0] crs_top_i = cand0_i[CAND_W-1:CRS_W-1];
  wire [CAND_W-CRS_W:0] crs_top_q = cand0_q[CAND_W-1:CRS_W-1];
  wire crs_fit_i = (&crs_top_i) || !(|crs_top_i);
  wire crs_fit_q = (&crs_top_q) || !(|crs_top_q);
  wire last_fit_i = fits_mant(cand_last_i);
  wire last_fit_q = fits_mant(cand_last_q);

  wire [CRS_W-1:0] crs_i = crs_fit_i ? cand0_i[CRS_W-1:0] : (cand0_i[CAND_W-1] ? CRS_MIN : CRS_MAX);
  wire [CRS_W-1:0] crs_q = crs_fit_q ? cand0_q[CRS_W-1:0] : (cand0_q[CAND_W-1] ? CRS_MIN : CRS_MAX);
  wire [MANT_W-1:0] sat_i = last_fit_i ? cand_last_i[MANT_W-1:0] : (cand_last_i[CAND_W-1] ? MANT_MIN : MANT_MAX);
  wire [MANT_W-1:0] sat_q = last_fit_q ? cand_last_q[MANT_W-1:0] : (cand_last_q[CAND_W-1] ? MANT_MIN : MANT_MAX);

  // smallest shift that fits
  reg [SHIFT_W-1:0] shift;
  reg [MANT_W-1:0] mant_i;
  reg [MANT_W-1:0] mant_q;
  integer k;

  always @(*) begin
    shift  = LAST[SHIFT_W-1:0];
    mant_i = sat_i;
    mant_q = sat_q;
    for (k = LAST - 1; k >= 0; k = k - 1) begin
      if (fit[k]) begin
        shift  = k[SHIFT_W-1:0];
        mant_i = cand_i[k*CAND_W+:MANT_W];
        mant_q = cand_q[k*CAND_W+:MANT_W];
      end
    end
  end

  always @(posedge clk) begin
    m_crs_data_reg   <= {crs_q, crs_i};
    m_store_data_reg <= {shift, mant_q, mant_i};
  end

endmodule
