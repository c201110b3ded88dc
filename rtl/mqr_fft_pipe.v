`include "mqr_defs.vh"

module mqr_fft_pipe #(
    parameter integer DATA_W = 28
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             in_valid,
    input  wire                             in_eos,
    input  wire        [`MQR_BIN_IDX_W-1:0] in_pos,
    input  wire        [  `MQR_NSIZE_W-1:0] in_nsize,
    input  wire signed [        DATA_W-1:0] in_re,
    input  wire signed [        DATA_W-1:0] in_im,
    output wire                             out_valid,
    output wire                             out_eos,
    output wire        [`MQR_BIN_IDX_W-1:0] out_pos,
    output wire        [  `MQR_NSIZE_W-1:0] out_nsize,
    output wire                             out_clip,
    output wire signed [`MQR_FFT_BIN_W-1:0] out_re,
    output wire signed [`MQR_FFT_BIN_W-1:0] out_im
);

  localparam integer STAGES = 11;

  // stage inputs, stage 0 being the pipeline input
  wire                             stage_valid [0:STAGES-1];
  wire                             stage_eos   [0:STAGES-1];
  wire        [`MQR_BIN_IDX_W-1:0] stage_pos   [0:STAGES-1];
  wire        [  `MQR_NSIZE_W-1:0] stage_nsize [0:STAGES-1];
  wire                             stage_clip  [0:STAGES-1];
  wire                             stage_rotate[0:STAGES-1];
  wire signed [        DATA_W-1:0] stage_re    [0:STAGES-1];
  wire signed [        DATA_W-1:0] stage_im    [0:STAGES-1];

  assign stage_valid[0] = in_valid;
  assign stage_eos[0]   = in_eos;
  assign stage_pos[0]   = in_pos;
  assign stage_nsize[0] = in_nsize;
  assign stage_clip[0]  = 1'b0;
  assign stage_rotate[0] = 1'b0;
  assign stage_re[0]    = in_re;
  assign stage_im[0]    = in_im;

  genvar stage;
  generate
    for (stage = 0; stage < STAGES - 1; stage = stage + 1) begin : g_stage
      localparam integer LOG_DELAY = STAGES - 1 - stage;
      localparam integer PAIR_SECOND = LOG_DELAY % 2;

      wire                             bf_valid;
      wire                             bf_eos;
      wire        [`MQR_BIN_IDX_W-1:0] bf_pos;
      wire        [  `MQR_NSIZE_W-1:0] bf_nsize;
      wire                             bf_clip;
      wire                             bf_rotate;
      wire signed [        DATA_W-1:0] bf_re;
      wire signed [        DATA_W-1:0] bf_im;

      mqr_fft_bf #(
          .LOG_DELAY  (LOG_DELAY),
          .ROTATE     (PAIR_SECOND),
          .NEXT_ROTATE(1 - PAIR_SECOND),
          .DATA_W     (DATA_W),
          .OUT_W      (DATA_W),
          .SHIFT      (PAIR_SECOND)
      ) u_bf (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (stage_valid[stage]),
          .in_eos    (stage_eos[stage]),
          .in_pos    (stage_pos[stage]),
          .in_nsize  (stage_nsize[stage]),
          .in_clip   (stage_clip[stage]),
          .in_rotate (stage_rotate[stage]),
          .in_re     (stage_re[stage]),
          .in_im     (stage_im[stage]),
          .out_valid (bf_valid),
          .out_eos   (bf_eos),
          .out_pos   (bf_pos),
          .out_nsize (bf_nsize),
          .out_clip  (bf_clip),
          .out_rotate(bf_rotate),
          .out_re    (bf_re),
          .out_im    (bf_im)
      );

      if (PAIR_SECOND != 0) begin : g_twiddle
        mqr_fft_tw #(
            .LOG_DELAY(LOG_DELAY),
            .DATA_W   (DATA_W)
        ) u_tw (
            .clk      (clk),
            .rst_n    (rst_n),
            .in_valid (bf_valid),
            .in_eos   (bf_eos),
            .in_pos   (bf_pos),
            .in_nsize (bf_nsize),
            .in_clip  (bf_clip),
            .in_re    (bf_re),
            .in_im    (bf_im),
            .out_valid(stage_valid[stage+1]),
            .out_eos  (stage_eos[stage+1]),
            .out_pos  (stage_pos[stage+1]),
            .out_nsize(stage_nsize[stage+1]),
            .out_clip (stage_clip[stage+1]),
            .out_re   (stage_re[stage+1]),
            .out_im   (stage_im[stage+1])
        );

        assign stage_rotate[stage+1] = 1'b0;
      end else begin : g_direct
        assign stage_valid[stage+1] = bf_valid;
        assign stage_eos[stage+1]   = bf_eos;
        assign stage_pos[stage+1]   = bf_pos;
        assign stage_nsize[stage+1] = bf_nsize;
        assign stage_clip[stage+1]  = bf_clip;
        assign stage_rotate[stage+1] = bf_rotate;
        assign stage_re[stage+1]    = bf_re;
        assign stage_im[stage+1]    = bf_im;
      end
    end
  endgenerate

  // last radix-2 stage rounds off the two guard bits into the bin width
  wire unused_last_rotate;

  mqr_fft_bf #(
      .LOG_DELAY  (0),
      .ROTATE     (0),
      .NEXT_ROTATE(0),
      .DATA_W     (DATA_W),
      .OUT_W      (`MQR_FFT_BIN_W),
      .SHIFT      (2)
  ) u_last (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (stage_valid[STAGES-1]),
      .in_eos    (stage_eos[STAGES-1]),
      .in_pos    (stage_pos[STAGES-1]),
      .in_nsize  (stage_nsize[STAGES-1]),
      .in_clip   (stage_clip[STAGES-1]),
      .in_rotate (stage_rotate[STAGES-1]),
      .in_re     (stage_re[STAGES-1]),
      .in_im     (stage_im[STAGES-1]),
      .out_valid (out_valid),
      .out_eos   (out_eos),
      .out_pos   (out_pos),
      .out_nsize (out_nsize),
      .out_clip  (out_clip),
      .out_rotate(unused_last_rotate),
      .out_re    (out_re),
      .out_im    (out_im)
  );

endmodule
