`include "mqr_defs.vh"

module mqr_fft #(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CARRIERS-1:0] cfg_input_en,
    input wire [NUM_CARRIERS-1:0] cfg_epoch,
    input wire [NUM_CARRIERS-1:0] cfg_tdd,
    input wire [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,
    input wire [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_RB_COUNT_W-1:0] ctx_rb_count,

    input wire s_td_valid,
    output wire s_td_ready,
    input wire [`MQR_LANE_W-1:0] s_td_lane,
    input wire [`MQR_COND_SAMPLE_W-1:0] s_td_data,
    input wire s_td_first,
    input wire s_td_last,
    input wire s_td_eos,
    input wire [`MQR_TAG_W-1:0] s_td_tag,

    input  wire [NUM_CARRIERS*NUM_ANTENNAS-1:0] rb_slot_free,
    output wire [NUM_CARRIERS*NUM_ANTENNAS-1:0] fft_slot_take,

    output wire m_bin_valid,
    output wire [2*`MQR_FFT_BIN_W-1:0] m_bin_data,
    output wire [`MQR_BIN_IDX_W-1:0] m_bin_index,
    output wire m_bin_first,
    output wire m_bin_last,
    output wire m_bin_eos,
    output wire [`MQR_TAG_W-1:0] m_bin_tag,

    output wire [NUM_CARRIERS-1:0] fft_busy,
    output wire [NUM_CARRIERS-1:0] fft_sat
);

  localparam integer LANES = NUM_CARRIERS * NUM_ANTENNAS;
  localparam integer DATA_W = 28;
  localparam integer FLIGHT_DEPTH = 8;
  localparam integer FLIGHT_W = $clog2(FLIGHT_DEPTH + 1);
  localparam integer LOG_MAX = 11;

  // buffers and scheduler
  wire        [         2*LANES-1:0] half_free;
  wire        [    NUM_CARRIERS-1:0] token_free;
  wire                               done_valid;
  wire        [   $clog2(LANES)-1:0] done_lane;
  wire                               done_half;
  wire        [      `MQR_TAG_W-1:0] done_tag;
  wire        [`MQR_FFT_SHIFT_W-1:0] done_shift;
  wire                               token_valid;
  wire        [      `MQR_TAG_W-1:0] token_tag;
  wire        [           LANES-1:0] lane_writing;
  wire                               issue_valid;
  wire                               issue_eos;
  wire        [   $clog2(LANES)-1:0] issue_lane;
  wire                               issue_half;
  wire        [  `MQR_BIN_IDX_W-1:0] issue_pos;
  wire        [    `MQR_NSIZE_W-1:0] issue_nsize;
  wire        [`MQR_FFT_SHIFT_W-1:0] issue_shift;
  wire                               start_valid;
  wire        [      `MQR_TAG_W-1:0] start_tag;
  wire        [    NUM_CARRIERS-1:0] carrier_held;
  wire                               pipe_valid;
  wire                               pipe_eos;
  wire        [  `MQR_BIN_IDX_W-1:0] pipe_pos;
  wire        [    `MQR_NSIZE_W-1:0] pipe_nsize;
  wire signed [          DATA_W-1:0] pipe_re;
  wire signed [          DATA_W-1:0] pipe_im;

  mqr_fft_buffer #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ANTENNAS(NUM_ANTENNAS),
      .DATA_W      (DATA_W)
  ) u_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_input_en(cfg_input_en),
      .cfg_epoch   (cfg_epoch),
      .cfg_tdd     (cfg_tdd),
      .ctx_table   (ctx_table),
      .ctx_rb_count(ctx_rb_count),
      .s_td_valid  (s_td_valid),
      .s_td_ready  (s_td_ready),
      .s_td_lane   (s_td_lane),
      .s_td_data   (s_td_data),
      .s_td_first  (s_td_first),
      .s_td_last   (s_td_last),
      .s_td_eos    (s_td_eos),
      .s_td_tag    (s_td_tag),
      .half_free   (half_free),
      .token_free  (token_free),
      .done_valid  (done_valid),
      .done_lane   (done_lane),
      .done_half   (done_half),
      .done_tag    (done_tag),
      .done_shift  (done_shift),
      .token_valid (token_valid),
      .token_tag   (token_tag),
      .lane_writing(lane_writing),
      .issue_valid (issue_valid),
      .issue_eos   (issue_eos),
      .issue_lane  (issue_lane),
      .issue_half  (issue_half),
      .issue_pos   (issue_pos),
      .issue_nsize (issue_nsize),
      .issue_shift (issue_shift),
      .pipe_valid  (pipe_valid),
      .pipe_eos    (pipe_eos),
      .pipe_pos    (pipe_pos),
      .pipe_nsize  (pipe_nsize),
      .pipe_re     (pipe_re),
      .pipe_im     (pipe_im)
  );

  mqr_fft_sched #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_input_en (cfg_input_en),
      .cfg_epoch    (cfg_epoch),
      .done_valid   (done_valid),
      .done_lane    (done_lane),
      .done_half    (done_half),
      .done_tag     (done_tag),
      .done_shift   (done_shift),
      .token_valid  (token_valid),
      .token_tag    (token_tag),
      .half_free    (half_free),
      .token_free   (token_free),
      .rb_slot_free (rb_slot_free),
      .fft_slot_take(fft_slot_take),
      .issue_valid  (issue_valid),
      .issue_eos    (issue_eos),
      .issue_lane   (issue_lane),
      .issue_half   (issue_half),
      .issue_pos    (issue_pos),
      .issue_nsize  (issue_nsize),
      .issue_shift  (issue_shift),
      .start_valid  (start_valid),
      .start_tag    (start_tag),
      .carrier_held (carrier_held)
  );

  // transform
  wire                             bin_valid;
  wire                             bin_eos;
  wire        [`MQR_BIN_IDX_W-1:0] bin_pos;
  wire        [  `MQR_NSIZE_W-1:0] bin_nsize;
  wire                             bin_clip;
  wire signed [`MQR_FFT_BIN_W-1:0] bin_re;
  wire signed [`MQR_FFT_BIN_W-1:0] bin_im;

  mqr_fft_pipe #(
      .DATA_W(DATA_W)
  ) u_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pipe_valid),
      .in_eos   (pipe_eos),
      .in_pos   (pipe_pos),
      .in_nsize (pipe_nsize),
      .in_re    (pipe_re),
      .in_im    (pipe_im),
      .out_valid(bin_valid),
      .out_eos  (bin_eos),
      .out_pos  (bin_pos),
      .out_nsize(bin_nsize),
      .out_clip (bin_clip),
      .out_re   (bin_re),
      .out_im   (bin_im)
  );

  // items in flight, in start order
  // the handshake of this fifo is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire flight_ready;
  wire flight_valid;
  wire [FLIGHT_W-1:0] flight_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MQR_TAG_W-1:0] flight_tag;

  wire [`MQR_BIN_IDX_W-1:0] bin_end = ({{(`MQR_BIN_IDX_W - 7) {1'b0}}, 7'h7f} << bin_nsize) | {{(`MQR_BIN_IDX_W - 7) {1'b0}}, 7'h7f};
  wire bin_final = bin_valid && (bin_eos || (bin_pos == bin_end));

  mqr_fifo #(
      .DEPTH(FLIGHT_DEPTH),
      .WIDTH(`MQR_TAG_W)
  ) u_flight (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(start_valid),
      .s_ready(flight_ready),
      .s_data (start_tag),
      .m_valid(flight_valid),
      .m_ready(bin_final),
      .m_data (flight_tag),
      .level  (flight_level)
  );

  // natural bin number from the stream position
  reg [`MQR_BIN_IDX_W-1:0] bin_reversed;
  integer b;
  always @(*) begin
    for (b = 0; b < LOG_MAX; b = b + 1) begin
      bin_reversed[b] = bin_pos[LOG_MAX-1-b];
    end
  end
  wire [                 3:0] bin_drop = 4'd4 - {1'b0, bin_nsize};
  wire [  `MQR_BIN_IDX_W-1:0] bin_index = bin_reversed >> bin_drop;

  // output register
  reg                         out_valid_reg;
  reg                         out_eos_reg;
  reg                         out_first_reg;
  reg                         out_last_reg;
  reg  [  `MQR_BIN_IDX_W-1:0] out_index_reg;
  reg  [2*`MQR_FFT_BIN_W-1:0] out_data_reg;
  reg  [      `MQR_TAG_W-1:0] out_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_eos_reg   <= 1'b0;
      out_first_reg <= 1'b0;
      out_last_reg  <= 1'b0;
    end else begin
      out_valid_reg <= bin_valid;
      out_eos_reg   <= bin_valid && bin_eos;
      out_first_reg <= bin_valid && !bin_eos && (bin_pos == {`MQR_BIN_IDX_W{1'b0}});
      out_last_reg  <= bin_valid && !bin_eos && (bin_pos == bin_end);
    end
  end

  always @(posedge clk) begin
    out_index_reg <= bin_eos ? {`MQR_BIN_IDX_W{1'b0}} : bin_index;
    out_data_reg  <= {bin_im, bin_re};
    out_tag_reg   <= flight_tag;
  end

  assign m_bin_valid = out_valid_reg;
  assign m_bin_eos   = out_eos_reg;
  assign m_bin_first = out_first_reg;
  assign m_bin_last  = out_last_reg;
  assign m_bin_index = out_index_reg;
  assign m_bin_data  = out_data_reg;
  assign m_bin_tag   = out_tag_reg;

  // saturation of a symbol, reported with its last bin
  reg symbol_clip_reg;
  reg [NUM_CARRIERS-1:0] sat_reg;

  wire bin_symbol_first = bin_valid && !bin_eos && (bin_pos == {`MQR_BIN_IDX_W{1'b0}});
  wire bin_symbol_last = bin_valid && !bin_eos && (bin_pos == bin_end);
  wire symbol_clip = bin_clip || (!bin_symbol_first && symbol_clip_reg);
  wire [`MQR_CARRIER_W-1:0] flight_carrier = `MQR_TAG_CARRIER(flight_tag);
  wire [NUM_CARRIERS-1:0] flight_carrier_hot = {{(NUM_CARRIERS - 1) {1'b0}}, 1'b1} << flight_carrier;

  always @(posedge clk) begin
    if (!rst_n) begin
      symbol_clip_reg <= 1'b0;
      sat_reg         <= {NUM_CARRIERS{1'b0}};
    end else begin
      if (bin_valid && !bin_eos) begin
        symbol_clip_reg <= symbol_clip;
      end
      sat_reg <= (bin_symbol_last && symbol_clip) ? flight_carrier_hot : {NUM_CARRIERS{1'b0}};
    end
  end

  assign fft_sat = sat_reg;

  // busy
  genvar carrier;
  generate
    for (carrier = 0; carrier < NUM_CARRIERS; carrier = carrier + 1) begin : g_busy
      localparam [`MQR_CARRIER_W-1:0] CODE = carrier;

      reg  [FLIGHT_W-1:0] flight_count_reg;
      reg                 busy_reg;
      wire                enter = start_valid && (`MQR_TAG_CARRIER(start_tag) == CODE);
      wire                leave = bin_final && (`MQR_TAG_CARRIER(flight_tag) == CODE);

      always @(posedge clk) begin
        if (!rst_n) begin
          flight_count_reg <= {FLIGHT_W{1'b0}};
          busy_reg         <= 1'b0;
        end else begin
          if (enter && !leave) begin
            flight_count_reg <= flight_count_reg + 1'b1;
          end else if (leave && !enter) begin
            flight_count_reg <= flight_count_reg - 1'b1;
          end
          busy_reg <= carrier_held[carrier] || (|lane_writing[carrier*NUM_ANTENNAS+:NUM_ANTENNAS]) ||
              (flight_count_reg != {FLIGHT_W{1'b0}}) || enter;
        end
      end

      assign fft_busy[carrier] = busy_reg;
    end
  endgenerate

endmodule
