`include "mqr_defs.vh"

// invariants of the lane reader at one antenna, which only the proofs read
module mqr_rb_lane_reader_proof_checker #(
    parameter int NUM_ANTENNAS = 1,
    parameter int OUT_W = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [      3:0] alloc_seq_reg,
    input logic [      3:0] rd_seq_reg,
    input logic [      3:0] wr_seq_reg,
    input logic [      3:0] held_reg,
    input logic             rd_active_reg,
    input logic             issued_reg,
    input logic             issued_last_reg,
    input logic [     10:0] issued_left_reg,
    input logic             env_open,
    input logic [      4:0] env_unwritten,
    input logic [      2:0] out_level,
    input logic [      1:0] out_wr_ptr,
    input logic [      1:0] out_rd_ptr,
    input logic [OUT_W-1:0] out_mem0,
    input logic [OUT_W-1:0] out_mem1,
    input logic [OUT_W-1:0] out_mem2,
    input logic [OUT_W-1:0] out_mem3,
    input logic [      2:0] mask_level,
    input logic [      1:0] mask_wr_ptr,
    input logic [      1:0] mask_rd_ptr,
    input logic [      2:0] token_level,
    input logic [      1:0] token_wr_ptr,
    input logic [      1:0] token_rd_ptr
);

  localparam int NA = NUM_ANTENNAS;
  localparam int OUT_LAST = NA * `MQR_RE_W + NA * `MQR_EXP_W + `MQR_SC_W + `MQR_TAG_W;
  localparam int OUT_EOS = OUT_LAST + 1;
  localparam int OUT_LEFT_LSB = OUT_EOS + 1;

  wire [3:0] ring_used = alloc_seq_reg - rd_seq_reg;

  // slots and ring entries
  always_comb i_held : assert (!rst_n || (held_reg <= 4'd8 && env_unwritten <= 5'd8));
  always_comb
    i_slots :
    assert (!rst_n || (5'(held_reg) == env_unwritten + 5'(ring_used) && ring_used <= 4'd8));
  always_comb i_write_seq : assert (!rst_n || wr_seq_reg + 4'(env_open) == alloc_seq_reg);
  always_comb i_active : assert (!rst_n || !rd_active_reg || ring_used != 4'd0);

  // queue pointers
  always_comb
    i_out_ptr : assert (!rst_n || (out_level <= 3'd4 && out_wr_ptr == out_rd_ptr + out_level[1:0]));
  always_comb
    i_mask_ptr :
    assert (!rst_n || (mask_level <= 3'd4 && mask_wr_ptr == mask_rd_ptr + mask_level[1:0]));
  always_comb
    i_token_ptr :
    assert (!rst_n || (token_level <= 3'd4 && token_wr_ptr == token_rd_ptr + token_level[1:0]));

  // output credits
  always_comb i_credit : assert (!rst_n || 4'(out_level) + 4'(issued_reg) <= 4'd4);

  // last flag of the beats in flight
  always_comb
    i_issued_last : assert (!rst_n || !issued_reg || issued_last_reg == (issued_left_reg == '0));
  logic [3:0][OUT_W-1:0] out_mem;
  assign out_mem = {out_mem3, out_mem2, out_mem1, out_mem0};
  for (genvar i = 0; i < 4; i++) begin : g_out
    wire [1:0] position = 2'(i) - out_rd_ptr;
    wire queued = {1'b0, position} < out_level;
    wire [OUT_W-1:0] beat = out_mem[i];
    always_comb
      i_out_last :
      assert (!rst_n || !queued || beat[OUT_EOS] ||
        beat[OUT_LAST] == (beat[OUT_LEFT_LSB+:`MQR_RE_LEFT_W] == '0));
  end

endmodule

bind mqr_rb_lane_reader mqr_rb_lane_reader_proof_checker #(
    .NUM_ANTENNAS(NUM_ANTENNAS),
    .OUT_W       (OUT_W)
) u_proof_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_seq_reg  (alloc_seq_reg),
    .rd_seq_reg     (rd_seq_reg),
    .wr_seq_reg     (wr_seq_reg[3:0]),
    .held_reg       (held_reg[3:0]),
    .rd_active_reg  (rd_active_reg),
    .issued_reg     (issued_reg),
    .issued_last_reg(issued_last_reg),
    .issued_left_reg(issued_left_reg),
    .env_open       (u_flow_checker.open[0]),
    .env_unwritten  (u_flow_checker.unwritten[4:0]),
    .out_level      (out_level),
    .out_wr_ptr     (u_out_fifo.wr_ptr_reg),
    .out_rd_ptr     (u_out_fifo.rd_ptr_reg),
    .out_mem0       (u_out_fifo.mem[0]),
    .out_mem1       (u_out_fifo.mem[1]),
    .out_mem2       (u_out_fifo.mem[2]),
    .out_mem3       (u_out_fifo.mem[3]),
    .mask_level     (mask_level),
    .mask_wr_ptr    (u_mask_fifo.wr_ptr_reg),
    .mask_rd_ptr    (u_mask_fifo.rd_ptr_reg),
    .token_level    (token_level),
    .token_wr_ptr   (u_token_fifo.wr_ptr_reg),
    .token_rd_ptr   (u_token_fifo.rd_ptr_reg)
);
