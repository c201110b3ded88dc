module mqr_ram_2p #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer BITS = DEPTH * WIDTH;

  // register-file macros: 128x64 for deep arrays, 32x46 for narrow shallow ones
  localparam integer MACRO_KIND = (BITS <= 4096) ? 0 : (DEPTH <= 32 && WIDTH <= 46) ? 2 : 1;
  localparam integer MACRO_DEPTH = (MACRO_KIND == 2) ? 32 : 128;
  localparam integer MACRO_WIDTH = (MACRO_KIND == 2) ? 46 : 64;
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (MACRO_KIND == 0) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macros
      wire [ROWS*COLS*MACRO_WIDTH-1:0] row_rdata;
      wire [     COLS*MACRO_WIDTH-1:0] wr_data_padded;
      wire [                ROW_W-1:0] wr_row;
      wire [                ROW_W-1:0] rd_row;
      reg  [                ROW_W-1:0] rd_row_reg;

      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [MACRO_ADDR_W-1:0] macro_rd_addr;

      if (ADDR_W < MACRO_ADDR_W) begin : g_addr_pad
        assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      end else begin : g_addr_low
        assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
      end

      assign wr_data_padded = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};
      if (ROWS > 1) begin : g_rows
        assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_wen = wr_en && (wr_row == row);
        wire row_ren = rd_en && (rd_row == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] macro_rd;
          assign row_rdata[(row*COLS+col)*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd;
          if (MACRO_KIND == 1) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_wen),
                .waddr_in (macro_wr_addr),
                .wdata_in (wr_data_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .ren_in   (row_ren),
                .raddr_in (macro_rd_addr),
                .rdata_out(macro_rd)
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_wen),
                .waddr_in (macro_wr_addr),
                .wdata_in (wr_data_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .ren_in   (row_ren),
                .raddr_in (macro_rd_addr),
                .rdata_out(macro_rd)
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
            ((rd_row_reg == ROW_ID) ? row_rdata[row*COLS*MACRO_WIDTH+:COLS*MACRO_WIDTH] : {(COLS * MACRO_WIDTH) {1'b0}});
      end
      wire [COLS*MACRO_WIDTH-1:0] selected_row = select_chain[ROWS*COLS*MACRO_WIDTH+:COLS*MACRO_WIDTH];
      assign rd_data = selected_row[WIDTH-1:0];
    end
  endgenerate

endmodule
