`include "mqr_defs.vh"

module mqr_fft_tw #(
    parameter integer LOG_DELAY = 9,
    parameter integer DATA_W = 28
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             in_valid,
    input  wire                             in_eos,
    input  wire        [`MQR_BIN_IDX_W-1:0] in_pos,
    input  wire        [  `MQR_NSIZE_W-1:0] in_nsize,
    input  wire                             in_clip,
    input  wire signed [        DATA_W-1:0] in_re,
    input  wire signed [        DATA_W-1:0] in_im,
    output wire                             out_valid,
    output wire                             out_eos,
    output wire        [`MQR_BIN_IDX_W-1:0] out_pos,
    output wire        [  `MQR_NSIZE_W-1:0] out_nsize,
    output wire                             out_clip,
    output wire signed [        DATA_W-1:0] out_re,
    output wire signed [        DATA_W-1:0] out_im
);

  localparam integer INDEX_W = 11;
  localparam integer EXP_W = LOG_DELAY + 2;
  localparam integer TW_W = 22;
  localparam integer TABLE_W = TW_W - 1;
  localparam integer PROD_W = DATA_W + TW_W;
  localparam integer ACC_W = PROD_W + 1;
  localparam integer SPLIT = 11;
  localparam integer HIGH_W = TW_W - SPLIT;
  localparam integer DATA_SPLIT = DATA_W / 2;
  localparam integer UPPER_W = DATA_W - DATA_SPLIT;
  localparam integer PART_W = DATA_SPLIT + SPLIT + 1;
  localparam integer TW_FRAC = 20;
  localparam integer SCALED_W = ACC_W - TW_FRAC;
  localparam integer LATENCY = 7;
  localparam integer SIDE_W = 2 + `MQR_BIN_IDX_W + `MQR_NSIZE_W;

  // twiddle index n3 * (k1 + 2 k2) in units of the 2048-point angle
  wire k1 = in_pos[LOG_DELAY+1];
  wire k2 = in_pos[LOG_DELAY];
  wire [EXP_W-1:0] n3 = {2'b00, in_pos[LOG_DELAY-1:0]};
  wire [EXP_W-1:0] twiddle_exp = (k2 ? {n3[EXP_W-2:0], 1'b0} : {EXP_W{1'b0}}) + (k1 ? n3 : {EXP_W{1'b0}});
  wire [INDEX_W-1:0] twiddle_index = {{(INDEX_W - EXP_W) {1'b0}}, twiddle_exp} << (9 - LOG_DELAY);

  // sideband delay
  reg [SIDE_W-1:0] side_reg[0:LATENCY-1];
  reg valid_reg[0:LATENCY-1];

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < LATENCY; i = i + 1) begin
        valid_reg[i] <= 1'b0;
      end
    end else begin
      valid_reg[0] <= in_valid;
      for (i = 1; i < LATENCY; i = i + 1) begin
        valid_reg[i] <= valid_reg[i-1];
      end
    end
  end

  always @(posedge clk) begin
    side_reg[0] <= {in_eos, in_clip, in_pos, in_nsize};
    for (i = 1; i < LATENCY; i = i + 1) begin
      side_reg[i] <= side_reg[i-1];
    end
  end

  // index
  reg        [INDEX_W-1:0] index_reg;
  reg signed [ DATA_W-1:0] index_re_reg;
  reg signed [ DATA_W-1:0] index_im_reg;

  always @(posedge clk) begin
    index_reg    <= twiddle_index;
    index_re_reg <= in_re;
    index_im_reg <= in_im;
  end

  // table
  wire       [TABLE_W-1:0] table_cos;
  wire       [TABLE_W-1:0] table_sin;
  reg        [        1:0] quadrant_reg;
  reg signed [ DATA_W-1:0] table_re_reg;
  reg signed [ DATA_W-1:0] table_im_reg;

  mqr_fft_twiddle_rom u_rom (
      .clk    (clk),
      .en     (valid_reg[0]),
      .addr   (index_reg[8:0]),
      .cos_out(table_cos),
      .sin_out(table_sin)
  );

  always @(posedge clk) begin
    quadrant_reg <= index_reg[10:9];
    table_re_reg <= index_re_reg;
    table_im_reg <= index_im_reg;
  end

  // quadrant
  wire signed [TW_W-1:0] cos_value = {1'b0, table_cos};
  wire signed [TW_W-1:0] sin_value = {1'b0, table_sin};
  reg signed  [TW_W-1:0] twiddle_re_next;
  reg signed  [TW_W-1:0] twiddle_im_next;

  always @(*) begin
    case (quadrant_reg)
      2'd0: begin
        twiddle_re_next = cos_value;
        twiddle_im_next = -sin_value;
      end
      2'd1: begin
        twiddle_re_next = -sin_value;
        twiddle_im_next = -cos_value;
      end
      2'd2: begin
        twiddle_re_next = -cos_value;
        twiddle_im_next = sin_value;
      end
      default: begin
        twiddle_re_next = sin_value;
        twiddle_im_next = cos_value;
      end
    endcase
  end

  // each half of the data word reads its own copy of the twiddle, so that a
  // twiddle bit drives the rows of one 14-bit multiplier. keep stops
  // synthesis from joining the copies again
  reg signed [TW_W-1:0] twiddle_rr_upper_reg;
  reg signed [TW_W-1:0] twiddle_ii_upper_reg;
  reg signed [TW_W-1:0] twiddle_ri_upper_reg;
  reg signed [TW_W-1:0] twiddle_ir_upper_reg;
  reg signed [TW_W-1:0] twiddle_rr_lower_reg;
  reg signed [TW_W-1:0] twiddle_ii_lower_reg;
  reg signed [TW_W-1:0] twiddle_ri_lower_reg;
  reg signed [TW_W-1:0] twiddle_ir_lower_reg;

  (* keep *)
  always @(posedge clk) begin
    twiddle_rr_upper_reg <= twiddle_re_next;
    twiddle_ii_upper_reg <= twiddle_im_next;
    twiddle_ri_upper_reg <= twiddle_im_next;
    twiddle_ir_upper_reg <= twiddle_re_next;
    twiddle_rr_lower_reg <= twiddle_re_next;
    twiddle_ii_lower_reg <= twiddle_im_next;
    twiddle_ri_lower_reg <= twiddle_im_next;
    twiddle_ir_lower_reg <= twiddle_re_next;
  end

  // the data word is registered once for each piece of the twiddle as well,
  // so that a data bit drives one multiplier instead of four
  reg signed [DATA_W-1:0] data_rr_high_reg;
  reg signed [DATA_W-1:0] data_ii_high_reg;
  reg signed [DATA_W-1:0] data_ri_high_reg;
  reg signed [DATA_W-1:0] data_ir_high_reg;
  reg signed [DATA_W-1:0] data_rr_low_reg;
  reg signed [DATA_W-1:0] data_ii_low_reg;
  reg signed [DATA_W-1:0] data_ri_low_reg;
  reg signed [DATA_W-1:0] data_ir_low_reg;

  (* keep *)
  always @(posedge clk) begin
    data_rr_high_reg <= table_re_reg;
    data_ii_high_reg <= table_im_reg;
    data_ri_high_reg <= table_re_reg;
    data_ir_high_reg <= table_im_reg;
    data_rr_low_reg  <= table_re_reg;
    data_ii_low_reg  <= table_im_reg;
    data_ri_low_reg  <= table_re_reg;
    data_ir_low_reg  <= table_im_reg;
  end

  // partial products: the twiddle is split at bit SPLIT and the data word at
  // bit DATA_SPLIT, and the four pieces of a product are summed in the next
  // stage. the whole data word times a twiddle piece missed the clock in the
  // whole build, through the fan-out of the recoded twiddle bits and the
  // carry chain of the product
  function automatic signed [UPPER_W-1:0] data_upper(input signed [DATA_W-1:0] value);
    data_upper = value[DATA_W-1:DATA_SPLIT];
  endfunction

  function automatic signed [DATA_SPLIT:0] data_lower(input signed [DATA_W-1:0] value);
    data_lower = {1'b0, value[DATA_SPLIT-1:0]};
  endfunction

  function automatic signed [HIGH_W-1:0] twiddle_high(input signed [TW_W-1:0] value);
    twiddle_high = value[TW_W-1:SPLIT];
  endfunction

  function automatic signed [SPLIT:0] twiddle_low(input signed [TW_W-1:0] value);
    twiddle_low = {1'b0, value[SPLIT-1:0]};
  endfunction

  reg signed [PART_W-1:0] part_rr_upper_high_reg;
  reg signed [PART_W-1:0] part_ii_upper_high_reg;
  reg signed [PART_W-1:0] part_ri_upper_high_reg;
  reg signed [PART_W-1:0] part_ir_upper_high_reg;
  reg signed [PART_W-1:0] part_rr_lower_high_reg;
  reg signed [PART_W-1:0] part_ii_lower_high_reg;
  reg signed [PART_W-1:0] part_ri_lower_high_reg;
  reg signed [PART_W-1:0] part_ir_lower_high_reg;
  reg signed [PART_W-1:0] part_rr_upper_low_reg;
  reg signed [PART_W-1:0] part_ii_upper_low_reg;
  reg signed [PART_W-1:0] part_ri_upper_low_reg;
  reg signed [PART_W-1:0] part_ir_upper_low_reg;
  reg signed [PART_W-1:0] part_rr_lower_low_reg;
  reg signed [PART_W-1:0] part_ii_lower_low_reg;
  reg signed [PART_W-1:0] part_ri_lower_low_reg;
  reg signed [PART_W-1:0] part_ir_lower_low_reg;

  always @(posedge clk) begin
    part_rr_upper_high_reg <= data_upper(data_rr_high_reg) * twiddle_high(twiddle_rr_upper_reg);
    part_ii_upper_high_reg <= data_upper(data_ii_high_reg) * twiddle_high(twiddle_ii_upper_reg);
    part_ri_upper_high_reg <= data_upper(data_ri_high_reg) * twiddle_high(twiddle_ri_upper_reg);
    part_ir_upper_high_reg <= data_upper(data_ir_high_reg) * twiddle_high(twiddle_ir_upper_reg);
    part_rr_lower_high_reg <= data_lower(data_rr_high_reg) * twiddle_high(twiddle_rr_lower_reg);
    part_ii_lower_high_reg <= data_lower(data_ii_high_reg) * twiddle_high(twiddle_ii_lower_reg);
    part_ri_lower_high_reg <= data_lower(data_ri_high_reg) * twiddle_high(twiddle_ri_lower_reg);
    part_ir_lower_high_reg <= data_lower(data_ir_high_reg) * twiddle_high(twiddle_ir_lower_reg);
    part_rr_upper_low_reg  <= data_upper(data_rr_low_reg) * twiddle_low(twiddle_rr_upper_reg);
    part_ii_upper_low_reg  <= data_upper(data_ii_low_reg) * twiddle_low(twiddle_ii_upper_reg);
    part_ri_upper_low_reg  <= data_upper(data_ri_low_reg) * twiddle_low(twiddle_ri_upper_reg);
    part_ir_upper_low_reg  <= data_upper(data_ir_low_reg) * twiddle_low(twiddle_ir_upper_reg);
    part_rr_lower_low_reg  <= data_lower(data_rr_low_reg) * twiddle_low(twiddle_rr_lower_reg);
    part_ii_lower_low_reg  <= data_lower(data_ii_low_reg) * twiddle_low(twiddle_ii_lower_reg);
    part_ri_lower_low_reg  <= data_lower(data_ri_low_reg) * twiddle_low(twiddle_ri_lower_reg);
    part_ir_lower_low_reg  <= data_lower(data_ir_low_reg) * twiddle_low(twiddle_ir_lower_reg);
  end

  // partial sums
  function automatic signed [ACC_W-1:0] join_parts(input signed [PART_W-1:0] upper,
                                                   input signed [PART_W-1:0] lower);
    join_parts = ({{(ACC_W - PART_W) {upper[PART_W-1]}}, upper} <<< DATA_SPLIT)
        + {{(ACC_W - PART_W) {lower[PART_W-1]}}, lower};
  endfunction

  wire signed [ACC_W-1:0] sum_rr_high = join_parts(part_rr_upper_high_reg, part_rr_lower_high_reg);
  wire signed [ACC_W-1:0] sum_ii_high = join_parts(part_ii_upper_high_reg, part_ii_lower_high_reg);
  wire signed [ACC_W-1:0] sum_ri_high = join_parts(part_ri_upper_high_reg, part_ri_lower_high_reg);
  wire signed [ACC_W-1:0] sum_ir_high = join_parts(part_ir_upper_high_reg, part_ir_lower_high_reg);
  wire signed [ACC_W-1:0] sum_rr_low = join_parts(part_rr_upper_low_reg, part_rr_lower_low_reg);
  wire signed [ACC_W-1:0] sum_ii_low = join_parts(part_ii_upper_low_reg, part_ii_lower_low_reg);
  wire signed [ACC_W-1:0] sum_ri_low = join_parts(part_ri_upper_low_reg, part_ri_lower_low_reg);
  wire signed [ACC_W-1:0] sum_ir_low = join_parts(part_ir_upper_low_reg, part_ir_lower_low_reg);

  reg signed  [ACC_W-1:0] high_re_reg;
  reg signed  [ACC_W-1:0] high_im_reg;
  reg signed  [ACC_W-1:0] low_re_reg;
  reg signed  [ACC_W-1:0] low_im_reg;

  always @(posedge clk) begin
    high_re_reg <= sum_rr_high - sum_ii_high;
    high_im_reg <= sum_ri_high + sum_ir_high;
    low_re_reg  <= sum_rr_low - sum_ii_low;
    low_im_reg  <= sum_ri_low + sum_ir_low;
  end

  // combine and scale, a stage of its own because the two carry chains
  // missed the clock in one cycle
  wire signed [ACC_W-1:0] acc_re = (high_re_reg <<< SPLIT) + low_re_reg;
  wire signed [ACC_W-1:0] acc_im = (high_im_reg <<< SPLIT) + low_im_reg;
  wire signed [ACC_W-1:0] acc_re_shifted = acc_re >>> TW_FRAC;
  wire signed [ACC_W-1:0] acc_im_shifted = acc_im >>> TW_FRAC;

  // half to even, from the low end of the carry chain
  function automatic round_up(input [TW_FRAC:0] low);
    round_up = low[TW_FRAC-1] && (low[TW_FRAC] || (|low[TW_FRAC-2:0]));
  endfunction

  reg signed [SCALED_W-1:0] acc_re_scaled_reg;
  reg signed [SCALED_W-1:0] acc_im_scaled_reg;
  reg                       acc_re_up_reg;
  reg                       acc_im_up_reg;

  always @(posedge clk) begin
    acc_re_scaled_reg <= acc_re_shifted[SCALED_W-1:0];
    acc_im_scaled_reg <= acc_im_shifted[SCALED_W-1:0];
    acc_re_up_reg     <= round_up(acc_re[TW_FRAC:0]);
    acc_im_up_reg     <= round_up(acc_im[TW_FRAC:0]);
  end

  // round and saturate, registered apart from the sum because the ripple
  // carry of the sum and the wide select of the saturation left too little
  // margin together. the rounded value cannot wrap, as the scaled sum stays
  // two bits inside its width
  wire signed [SCALED_W-1:0] acc_re_rounded = acc_re_scaled_reg + {{(SCALED_W - 1) {1'b0}}, acc_re_up_reg};
  wire signed [SCALED_W-1:0] acc_im_rounded = acc_im_scaled_reg + {{(SCALED_W - 1) {1'b0}}, acc_im_up_reg};

  localparam integer SAT_IN_W = SCALED_W;
  localparam integer SAT_OUT_W = DATA_W;
  `include "mqr_saturate.vh"

  wire       [  DATA_W:0] acc_re_sat = saturate(acc_re_rounded);
  wire       [  DATA_W:0] acc_im_sat = saturate(acc_im_rounded);

  reg signed [DATA_W-1:0] out_re_reg;
  reg signed [DATA_W-1:0] out_im_reg;
  reg                     out_clip_reg;

  always @(posedge clk) begin
    out_re_reg   <= acc_re_sat[DATA_W-1:0];
    out_im_reg   <= acc_im_sat[DATA_W-1:0];
    out_clip_reg <= acc_re_sat[DATA_W] || acc_im_sat[DATA_W];
  end

  wire side_clip;

  assign out_valid = valid_reg[LATENCY-1];
  assign {out_eos, side_clip, out_pos, out_nsize} = side_reg[LATENCY-1];
  assign out_clip = side_clip || out_clip_reg;
  assign out_re = out_re_reg;
  assign out_im = out_im_reg;

endmodule
