`include "mqr_defs.vh"

module mqr_rb_slot_store #(
    parameter integer BANK_DEPTH = 4800,
    parameter integer ADDR_W = 13
) (
    input wire clk,

    input wire wr_en,
    input wire wr_bank,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [`MQR_RE_STORE_W-1:0] wr_data,

    input wire rd_en,
    input wire rd_bank,
    input wire [ADDR_W-1:0] rd_addr,
    output wire [`MQR_RE_STORE_W-1:0] rd_data
);

  reg rd_bank_reg;
  wire [`MQR_RE_STORE_W-1:0] bank_rdata[0:1];

  always @(posedge clk) begin
    if (rd_en) begin
      rd_bank_reg <= rd_bank;
    end
  end

  // a write takes its bank, so the reader must not issue to it in that cycle
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire bank_wr = wr_en && (wr_bank == b);
      wire bank_rd = rd_en && (rd_bank == b) && !bank_wr;

      mqr_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(`MQR_RE_STORE_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_wr || bank_rd),
          .we   (bank_wr),
          .addr (bank_wr ? wr_addr : rd_addr),
          .wdata(wr_data),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  assign rd_data = bank_rdata[rd_bank_reg];

endmodule
