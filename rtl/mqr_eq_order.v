`include "mqr_defs.vh"

module mqr_eq_order #(
    parameter integer MAX_LAYERS = 4,
    parameter integer SIDE_W = 1,
    parameter integer FIFO_DEPTH = 32
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input  wire in_mmse,
    input  wire in_accept,
    input  wire sfbc_free,
    input  wire mmse_free,
    output wire in_grant,
    output wire pending,

    input wire sfbc_valid,
    input wire [2*`MQR_EQ_W-1:0] sfbc_sym,
    input wire [`MQR_SINR_W-1:0] sfbc_sinr,
    input wire [SIDE_W-1:0] sfbc_side,

    input wire mmse_valid,
    input wire [MAX_LAYERS*2*`MQR_EQ_W-1:0] mmse_sym,
    input wire [MAX_LAYERS*`MQR_SINR_W-1:0] mmse_sinr,
    input wire [SIDE_W-1:0] mmse_side,

    output wire m_valid,
    input wire m_ready,
    output wire [MAX_LAYERS*2*`MQR_EQ_W-1:0] m_sym,
    output wire [MAX_LAYERS*`MQR_SINR_W-1:0] m_sinr,
    output wire [SIDE_W-1:0] m_side
);

  localparam integer LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam integer SYM_W = 2 * `MQR_EQ_W;
  localparam integer FIFO_SYM_W = MAX_LAYERS * SYM_W;
  localparam integer FIFO_REST_W = MAX_LAYERS * `MQR_SINR_W + SIDE_W;
  localparam integer FIFO_W = FIFO_SYM_W + FIFO_REST_W;

  // the word is cut into arrays of at most 4096 bits, the largest kept in
  // flops
  localparam integer ARRAY_BITS = 4096;
  localparam integer CHUNK_W = ARRAY_BITS / FIFO_DEPTH;
  localparam integer CHUNKS = (FIFO_W + CHUNK_W - 1) / CHUNK_W;

  // credits for the output fifo
  reg [LEVEL_W-1:0] inflight_reg;
  reg [LEVEL_W-1:0] mmse_inflight_reg;
  wire [LEVEL_W-1:0] fifo_level;
  wire [LEVEL_W:0] committed = {1'b0, fifo_level} + {1'b0, inflight_reg};
  wire credit_ok = (committed < FIFO_DEPTH[LEVEL_W:0]);

  // paths take turns, so a beat never overtakes work of the other path
  wire mmse_idle = (mmse_inflight_reg == {LEVEL_W{1'b0}});
  wire other_idle = (mmse_inflight_reg == inflight_reg);
  wire path_ok = in_mmse ? (mmse_free && other_idle) : (sfbc_free && mmse_idle);
  wire in_keep_mmse = in_accept && in_mmse;
  wire fifo_in_valid = sfbc_valid || mmse_valid;

  assign in_grant = path_ok && credit_ok;
  assign pending  = (inflight_reg != {LEVEL_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      inflight_reg <= {LEVEL_W{1'b0}};
      mmse_inflight_reg <= {LEVEL_W{1'b0}};
    end else begin
      inflight_reg <= inflight_reg + {{(LEVEL_W - 1) {1'b0}}, in_accept} -
          {{(LEVEL_W - 1) {1'b0}}, fifo_in_valid};
      mmse_inflight_reg <= mmse_inflight_reg + {{(LEVEL_W - 1) {1'b0}}, in_keep_mmse} -
          {{(LEVEL_W - 1) {1'b0}}, mmse_valid};
    end
  end

  // fifo input, both paths
  wire [ FIFO_SYM_W-1:0] fifo_in_sym;
  wire [FIFO_REST_W-1:0] fifo_in_rest;

  generate
    if (MAX_LAYERS > 1) begin : g_fifo_in
      assign fifo_in_sym = mmse_valid ? mmse_sym : {{(MAX_LAYERS - 1) * SYM_W{1'b0}}, sfbc_sym};
      assign fifo_in_rest = mmse_valid ? {mmse_sinr, mmse_side} : {
        {(MAX_LAYERS - 1) * `MQR_SINR_W{1'b0}}, sfbc_sinr, sfbc_side
      };
    end else begin : g_fifo_in_single
      assign fifo_in_sym  = mmse_valid ? mmse_sym : sfbc_sym;
      assign fifo_in_rest = mmse_valid ? {mmse_sinr, mmse_side} : {sfbc_sinr, sfbc_side};
    end
  endgenerate

  wire fifo_in_ready;
  wire [CHUNKS-1:0] chunk_in_ready;
  wire [CHUNKS-1:0] chunk_out_valid;
  wire [CHUNKS*LEVEL_W-1:0] chunk_level;
  wire [CHUNKS*CHUNK_W-1:0] fifo_in_word = {
    {(CHUNKS * CHUNK_W - FIFO_W) {1'b0}}, fifo_in_rest, fifo_in_sym
  };
  wire [CHUNKS*CHUNK_W-1:0] fifo_out_word;

  genvar n;

  generate
    for (n = 0; n < CHUNKS; n = n + 1) begin : g_chunk
      mqr_fifo #(
          .DEPTH(FIFO_DEPTH),
          .WIDTH(CHUNK_W)
      ) u_out_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear  (1'b0),
          .s_valid(fifo_in_valid),
          .s_ready(chunk_in_ready[n]),
          .s_data (fifo_in_word[n*CHUNK_W+:CHUNK_W]),
          .m_valid(chunk_out_valid[n]),
          .m_ready(m_ready),
          .m_data (fifo_out_word[n*CHUNK_W+:CHUNK_W]),
          .level  (chunk_level[n*LEVEL_W+:LEVEL_W])
      );
    end
  endgenerate

  assign fifo_in_ready = chunk_in_ready[0];
  assign m_valid = chunk_out_valid[0];
  assign fifo_level = chunk_level[0+:LEVEL_W];

  wire [FIFO_REST_W-1:0] fifo_rest_out = fifo_out_word[FIFO_SYM_W+:FIFO_REST_W];

  assign m_sym = fifo_out_word[0+:FIFO_SYM_W];
  assign m_side = fifo_rest_out[SIDE_W-1:0];
  assign m_sinr = fifo_rest_out[FIFO_REST_W-1:SIDE_W];

endmodule
