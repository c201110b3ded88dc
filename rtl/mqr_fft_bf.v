`include "mqr_defs.vh"

module mqr_fft_bf #(
    parameter integer LOG_DELAY = 10,
    parameter integer ROTATE = 0,
    parameter integer NEXT_ROTATE = 0,
    parameter integer DATA_W = 28,
    parameter integer OUT_W = 28,
    parameter integer SHIFT = 1
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             in_valid,
    input  wire                             in_eos,
    input  wire        [`MQR_BIN_IDX_W-1:0] in_pos,
    input  wire        [  `MQR_NSIZE_W-1:0] in_nsize,
    input  wire                             in_clip,
    input  wire                             in_rotate,
    input  wire signed [        DATA_W-1:0] in_re,
    input  wire signed [        DATA_W-1:0] in_im,
    output wire                             out_valid,
    output wire                             out_eos,
    output wire        [`MQR_BIN_IDX_W-1:0] out_pos,
    output wire        [  `MQR_NSIZE_W-1:0] out_nsize,
    output wire                             out_clip,
    output wire                             out_rotate,
    output wire signed [         OUT_W-1:0] out_re,
    output wire signed [         OUT_W-1:0] out_im
);

  localparam integer DELAY = 1 << LOG_DELAY;
  localparam integer LINE_W = 3 + 2 * DATA_W;
  localparam integer SUM_W = DATA_W + 2;
  localparam integer LOW_W = SHIFT + 1;
  localparam integer HALF_INDEX = (SHIFT > 0) ? SHIFT - 1 : 0;
  localparam integer STICKY_VALUE = (SHIFT > 1) ? (1 << (SHIFT - 1)) - 1 : 0;
  localparam [LOW_W-1:0] STICKY_MASK = STICKY_VALUE[LOW_W-1:0];
  localparam [3:0] LOG_DELAY_CODE = LOG_DELAY[3:0];
  localparam [`MQR_BIN_IDX_W-1:0] PAIR_BIT = 1 << LOG_DELAY;
  localparam signed [DATA_W-1:0] DATA_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};
  // a token leaves the line under a size code that no symbol uses, which
  // also makes it active in every later stage
  localparam [`MQR_NSIZE_W-1:0] NSIZE_TOKEN = {`MQR_NSIZE_W{1'b1}};

  // stage mode from the sample at the input; a token of an active size goes
  // through the line like a fill sample, so it keeps its place behind the
  // item it follows
  wire [3:0] log_size = {1'b0, in_nsize} + 4'd7;
  wire in_active = in_valid && (log_size > LOG_DELAY_CODE);
  wire butterfly = in_active && !in_eos && in_pos[LOG_DELAY];
  wire bypass = in_valid && !in_active;

  // delay line
  wire [LINE_W-1:0] line_in;
  wire [LINE_W-1:0] line_out;
  wire line_primed;

  mqr_fft_delay #(
      .DEPTH(DELAY),
      .WIDTH(LINE_W)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (line_in),
      .out_data(line_out),
      .primed  (line_primed)
  );

  wire held_valid = line_out[LINE_W-1] && line_primed;
  wire held_clip = line_out[LINE_W-2];
  wire held_eos = line_out[LINE_W-3];
  wire signed [DATA_W-1:0] held_im = line_out[DATA_W+:DATA_W];
  wire signed [DATA_W-1:0] held_re = line_out[0+:DATA_W];

  // the line keeps no position or size: the partner of a butterfly sits D
  // before the input, and any other entry follows the previous output
  reg [`MQR_BIN_IDX_W-1:0] out_pos_reg;
  reg [`MQR_NSIZE_W-1:0] out_nsize_reg;

  wire [`MQR_BIN_IDX_W-1:0] held_pos = butterfly ? (in_pos & ~PAIR_BIT) : out_pos_reg + 1'b1;
  wire        [  `MQR_NSIZE_W-1:0] held_nsize = butterfly ? in_nsize : held_eos ? NSIZE_TOKEN : out_nsize_reg;

  // trivial rotation by -j, where -re of the most negative value saturates
  wire rotate_now;
  generate
    if (ROTATE != 0) begin : g_rotate
      // the stage before decodes the select from in_pos a cycle early, because
      // its fan-out ahead of the adders set the critical path of the build
      assign rotate_now = in_rotate;
    end else begin : g_no_rotate
      assign rotate_now = 1'b0;
    end
  endgenerate

  wire rotate_clip = rotate_now && (in_re == DATA_MIN);
  wire signed [SUM_W-1:0] rotate_fix = {{(SUM_W - 1) {1'b0}}, rotate_clip};

  // sums and differences, exact
  wire signed [SUM_W-1:0] held_re_wide = {{2{held_re[DATA_W-1]}}, held_re};
  wire signed [SUM_W-1:0] held_im_wide = {{2{held_im[DATA_W-1]}}, held_im};
  wire signed [SUM_W-1:0] in_re_wide = {{2{in_re[DATA_W-1]}}, in_re};
  wire signed [SUM_W-1:0] in_im_wide = {{2{in_im[DATA_W-1]}}, in_im};

  wire signed [SUM_W-1:0] sum_re = rotate_now ? held_re_wide + in_im_wide : held_re_wide + in_re_wide;
  wire signed [SUM_W-1:0] diff_re = rotate_now ? held_re_wide - in_im_wide : held_re_wide - in_re_wide;
  wire signed [SUM_W-1:0] sum_im = rotate_now ? held_im_wide - in_re_wide - rotate_fix : held_im_wide + in_im_wide;
  wire signed [SUM_W-1:0] diff_im = rotate_now ? held_im_wide + in_re_wide + rotate_fix : held_im_wide - in_im_wide;

  // round half to even: the low bits of each exact result come from a
  // narrow adder of their own, so the increment joins the wide sum as an
  // operand instead of waiting for its carry chain
  wire [LOW_W-1:0] held_re_low = held_re[LOW_W-1:0];
  wire [LOW_W-1:0] held_im_low = held_im[LOW_W-1:0];
  wire [LOW_W-1:0] in_re_low = in_re[LOW_W-1:0];
  wire [LOW_W-1:0] in_im_low = in_im[LOW_W-1:0];
  wire [LOW_W-1:0] fix_low = {{(LOW_W - 1) {1'b0}}, rotate_clip};

  wire [LOW_W-1:0] sum_re_low = rotate_now ? held_re_low + in_im_low : held_re_low + in_re_low;
  wire [LOW_W-1:0] diff_re_low = rotate_now ? held_re_low - in_im_low : held_re_low - in_re_low;
  wire [LOW_W-1:0] sum_im_low = rotate_now ? held_im_low - in_re_low - fix_low : held_im_low + in_im_low;
  wire [LOW_W-1:0] diff_im_low = rotate_now ? held_im_low + in_re_low + fix_low : held_im_low - in_im_low;

  function automatic signed [SUM_W-1:0] round_step(input [LOW_W-1:0] low);
    reg up;
    begin
      up = (SHIFT > 0) && low[HALF_INDEX] && (low[SHIFT] || (|(low & STICKY_MASK)));
      round_step = {{(SUM_W - 1) {1'b0}}, up} <<< SHIFT;
    end
  endfunction

  wire signed [SUM_W-1:0] sum_re_rounded = sum_re + round_step(sum_re_low);
  wire signed [SUM_W-1:0] sum_im_rounded = sum_im + round_step(sum_im_low);
  wire signed [SUM_W-1:0] diff_re_rounded = diff_re + round_step(diff_re_low);
  wire signed [SUM_W-1:0] diff_im_rounded = diff_im + round_step(diff_im_low);

  wire signed [SUM_W-1:0] sum_re_scaled = sum_re_rounded >>> SHIFT;
  wire signed [SUM_W-1:0] sum_im_scaled = sum_im_rounded >>> SHIFT;
  wire signed [SUM_W-1:0] diff_re_scaled = diff_re_rounded >>> SHIFT;
  wire signed [SUM_W-1:0] diff_im_scaled = diff_im_rounded >>> SHIFT;

  // saturation to the output width
  localparam integer SAT_IN_W = SUM_W;
  localparam integer SAT_OUT_W = OUT_W;
  `include "mqr_saturate.vh"

  wire [OUT_W:0] sum_re_sat = saturate(sum_re_scaled);
  wire [OUT_W:0] sum_im_sat = saturate(sum_im_scaled);
  wire [OUT_W:0] diff_re_sat = saturate(diff_re_scaled);
  wire [OUT_W:0] diff_im_sat = saturate(diff_im_scaled);

  wire operand_clip = held_clip || in_clip || rotate_clip;
  wire sum_clip = operand_clip || sum_re_sat[OUT_W] || sum_im_sat[OUT_W];
  wire diff_clip = operand_clip || diff_re_sat[OUT_W] || diff_im_sat[OUT_W];

  wire signed [OUT_W-1:0] diff_re_out = diff_re_sat[OUT_W-1:0];
  wire signed [OUT_W-1:0] diff_im_out = diff_im_sat[OUT_W-1:0];
  wire signed [DATA_W-1:0] diff_re_line = {{(DATA_W - OUT_W) {diff_re_out[OUT_W-1]}}, diff_re_out};
  wire signed [DATA_W-1:0] diff_im_line = {{(DATA_W - OUT_W) {diff_im_out[OUT_W-1]}}, diff_im_out};

  // line write: differences in butterfly, the input otherwise
  wire signed [DATA_W-1:0] line_write_re = butterfly ? diff_re_line : in_re;
  wire signed [DATA_W-1:0] line_write_im = butterfly ? diff_im_line : in_im;
  wire line_write_clip = butterfly ? diff_clip : in_clip;

  assign line_in = {in_active, line_write_clip, in_eos, line_write_im, line_write_re};

  // output register
  reg                    out_valid_reg;
  reg                    out_eos_reg;
  reg                    out_clip_reg;
  reg signed [OUT_W-1:0] out_re_reg;
  reg signed [OUT_W-1:0] out_im_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (bypass) begin
      out_valid_reg <= 1'b1;
    end else begin
      out_valid_reg <= held_valid;
    end
  end

  always @(posedge clk) begin
    if (bypass) begin
      out_eos_reg   <= in_eos;
      out_pos_reg   <= in_pos;
      out_nsize_reg <= in_nsize;
      out_clip_reg  <= in_clip;
      out_re_reg    <= in_re[OUT_W-1:0];
      out_im_reg    <= in_im[OUT_W-1:0];
    end else if (butterfly) begin
      out_eos_reg   <= 1'b0;
      out_pos_reg   <= held_pos;
      out_nsize_reg <= held_nsize;
      out_clip_reg  <= sum_clip;
      out_re_reg    <= sum_re_sat[OUT_W-1:0];
      out_im_reg    <= sum_im_sat[OUT_W-1:0];
    end else begin
      out_eos_reg   <= held_eos;
      out_pos_reg   <= held_pos;
      out_nsize_reg <= held_nsize;
      out_clip_reg  <= held_clip;
      out_re_reg    <= held_re[OUT_W-1:0];
      out_im_reg    <= held_im[OUT_W-1:0];
    end
  end

  // rotation select of the next stage, decoded from the next out_pos
  generate
    if (NEXT_ROTATE != 0) begin : g_next_rotate
      wire [`MQR_BIN_IDX_W-1:0] next_pos = bypass ? in_pos : held_pos;
      reg out_rotate_reg;

      always @(posedge clk) begin
        out_rotate_reg <= next_pos[LOG_DELAY-1] && next_pos[LOG_DELAY];
      end

      assign out_rotate = out_rotate_reg;
    end else begin : g_no_next_rotate
      assign out_rotate = 1'b0;
    end
  endgenerate

  assign out_valid = out_valid_reg;
  assign out_eos   = out_eos_reg;
  assign out_pos   = out_pos_reg;
  assign out_nsize = out_nsize_reg;
  assign out_clip  = out_clip_reg;
  assign out_re    = out_re_reg;
  assign out_im    = out_im_reg;

endmodule
