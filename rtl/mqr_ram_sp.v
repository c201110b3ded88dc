module mqr_ram_sp #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 32,
    // 0 picks by size; 1 to 7 force 2048x39, 256x32, 128x64, 256x256,
    // 256x128, 256x64 and 64x256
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
  localparam integer BITS = DEPTH * WIDTH;

  // macro choice: deep arrays on 2048x39, mid on 256x32, shallow on 128x64
  localparam integer AUTO_KIND = (BITS <= 4096) ? 0 : (DEPTH > 256) ? 1 : (DEPTH > 128) ? 2 : 3;
  localparam integer MACRO_KIND = (MACRO != 0) ? MACRO : AUTO_KIND;
  localparam integer MACRO_DEPTH = (MACRO_KIND == 1) ? 2048 : (MACRO_KIND == 3) ? 128 : (MACRO_KIND == 7) ? 64 : 256;
  localparam integer MACRO_WIDTH = (MACRO_KIND == 1) ? 39 :
                                   (MACRO_KIND == 2) ? 32 :
                                   (MACRO_KIND == 4 || MACRO_KIND == 7) ? 256 :
                                   (MACRO_KIND == 5) ? 128 : 64;
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (MACRO_KIND == 0) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macros
      wire [ROWS*COLS*MACRO_WIDTH-1:0] row_rdata;
      wire [     COLS*MACRO_WIDTH-1:0] wdata_padded;
      wire [                ROW_W-1:0] row_sel;
      wire [         MACRO_ADDR_W-1:0] macro_addr;
      reg  [                ROW_W-1:0] row_sel_reg;

      assign wdata_padded = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};
      if (ADDR_W < MACRO_ADDR_W) begin : g_addr_pad
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr_low
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
      end
      if (ROWS > 1) begin : g_row_sel
        assign row_sel = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_row_zero
        assign row_sel = 1'b0;
      end

      always @(posedge clk) begin
        if (en && !we) begin
          row_sel_reg <= row_sel;
        end
      end

      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_en = en && (row_sel == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] macro_wd = wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] macro_rd;
          assign row_rdata[(row*COLS+col)*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd;
          if (MACRO_KIND == 1) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wd),
                .rd_out (macro_rd)
            );
          end else if (MACRO_KIND == 2) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wd),
                .rd_out (macro_rd)
            );
          end else if (MACRO_KIND == 4) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wd),
                .rd_out (macro_rd)
            );
          end else if (MACRO_KIND == 5) begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wd),
                .rd_out (macro_rd)
            );
          end else if (MACRO_KIND == 6) begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wd),
                .rd_out (macro_rd)
            );
          end else if (MACRO_KIND == 7) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wd),
                .rd_out (macro_rd)
            );
          end else begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wd),
                .rd_out (macro_rd)
            );
          end
        end
      end

      // one-hot row select, rows need not be a power of two
      wire [(ROWS+1)*COLS*MACRO_WIDTH-1:0] select_chain;
      assign select_chain[0+:COLS*MACRO_WIDTH] = {(COLS * MACRO_WIDTH) {1'b0}};
      for (row = 0; row < ROWS; row = row + 1) begin : g_select
        localparam [ROW_W-1:0] ROW_ID = row;
        assign select_chain[(row+1)*COLS*MACRO_WIDTH+:COLS*MACRO_WIDTH] =
            select_chain[row*COLS*MACRO_WIDTH+:COLS*MACRO_WIDTH] |
            ((row_sel_reg == ROW_ID) ? row_rdata[row*COLS*MACRO_WIDTH+:COLS*MACRO_WIDTH] : {(COLS * MACRO_WIDTH) {1'b0}});
      end
      wire [COLS*MACRO_WIDTH-1:0] selected_row = select_chain[ROWS*COLS*MACRO_WIDTH+:COLS*MACRO_WIDTH];
      assign rdata = selected_row[WIDTH-1:0];
    end
  endgenerate

endmodule
