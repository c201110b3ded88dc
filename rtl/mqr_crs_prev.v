`include "mqr_defs.vh"

module mqr_crs_prev #(
    parameter integer LANE_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire rd_en,
    input wire [LANE_W-1:0] rd_lane,
    input wire [`MQR_CRS_IDX_W-1:0] rd_m,
    output wire [`MQR_EST_RE_W-1:0] rd_data,

    input wire wr_en,
    input wire [LANE_W-1:0] wr_lane,
    input wire [`MQR_CRS_IDX_W-1:0] wr_m,
    input wire [`MQR_EST_RE_W-1:0] wr_data
);

  localparam integer RE_W = `MQR_EST_RE_W;
  localparam integer IDX_W = `MQR_CRS_IDX_W;
  localparam integer PAIR_W = IDX_W - 1;
  localparam integer WORD_W = 2 * RE_W;
  localparam integer DEPTH = (1 << LANE_W) << PAIR_W;
  localparam integer ADDR_W = LANE_W + PAIR_W;
  localparam integer MACRO_256X128 = 5;

  // a word holds estimates m and m + 1 (m even), and the pass writes each m
  // one cycle after reading it, so the array is read in the cycles of an
  // even read m and written in the cycles of an odd one
  wire read_word = rd_en && !rd_m[0];
  wire [ADDR_W-1:0] read_addr = {rd_lane, rd_m[IDX_W-1:1]};

  // write side: the even estimate waits for its odd neighbour, and the pair
  // is written one cycle after the odd one, when no read is due
  reg write_pending_reg;
  reg [ADDR_W-1:0] write_addr_reg;
  reg [RE_W-1:0] even_reg;
  reg [WORD_W-1:0] write_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pending_reg <= 1'b0;
    end else begin
      write_pending_reg <= wr_en && wr_m[0];
    end
  end

  always @(posedge clk) begin
    if (wr_en && !wr_m[0]) begin
      even_reg <= wr_data;
    end
    if (wr_en && wr_m[0]) begin
      write_addr_reg <= {wr_lane, wr_m[IDX_W-1:1]};
      write_word_reg <= {wr_data, even_reg};
    end
  end

  wire [WORD_W-1:0] word;

  mqr_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W),
      .MACRO(MACRO_256X128)
  ) u_ram (
      .clk  (clk),
      .en   (read_word || write_pending_reg),
      .we   (write_pending_reg),
      .addr (write_pending_reg ? write_addr_reg : read_addr),
      .wdata(write_word_reg),
      .rdata(word)
  );

  // read side: the odd estimate is held from the word of its even neighbour
  reg word_back_reg;
  reg odd_back_reg;
  reg [RE_W-1:0] odd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_back_reg <= 1'b0;
      odd_back_reg  <= 1'b0;
    end else begin
      word_back_reg <= read_word;
      odd_back_reg  <= rd_en && rd_m[0];
    end
  end

  always @(posedge clk) begin
    if (word_back_reg) begin
      odd_reg <= word[RE_W+:RE_W];
    end
  end

  assign rd_data = odd_back_reg ? odd_reg : word[0+:RE_W];

endmodule
