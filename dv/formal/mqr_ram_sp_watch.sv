// the RAM wrapper as the proofs see it: one watched address keeps its word,
// and a read of any other address returns a free value
module mqr_ram_sp #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 32,
    parameter integer MACRO = 0
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam integer ADDR_W = $clog2(DEPTH);

  // left undriven, so the proof script makes them free inputs
  wire [ADDR_W-1:0] watch_addr;
  wire [ WIDTH-1:0] other_data;

  reg               started = 1'b0;
  reg  [ WIDTH-1:0] word;
  reg  [ WIDTH-1:0] rdata_reg;

  wire              watch_write = en && we && (addr == watch_addr);

  always @(posedge clk) begin
    started <= 1'b1;
    if (watch_write) begin
      word <= wdata;
    end
    if (en && !we) begin
      rdata_reg <= (addr == watch_addr) ? word : other_data;
    end
  end

  m_watch_fixed :
  assume property (@(posedge clk) !started || watch_addr == $past(watch_addr));

  assign rdata = rdata_reg;

endmodule
