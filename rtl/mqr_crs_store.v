`include "mqr_defs.vh"

module mqr_crs_store #(
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,

    input wire wr_en,
    input wire [`MQR_ANT_W-1:0] wr_ant,
    input wire [`MQR_PORT_W-1:0] wr_port,
    input wire [`MQR_EST_SLOT_W-1:0] wr_slot,
    input wire [`MQR_CRS_IDX_W-1:0] wr_m,
    input wire [`MQR_RE_W-1:0] wr_data,

    input wire exp_wr_en,
    input wire exp_wr_group,
    input wire [`MQR_EST_SLOT_W-1:0] exp_wr_slot,
    input wire [`MQR_ANT_W-1:0] exp_wr_ant,
    input wire [`MQR_EXP_W-1:0] exp_wr_value,

    input wire noise_wr_en,
    input wire noise_wr_group,
    input wire [`MQR_EST_SLOT_W-1:0] noise_wr_slot,
    input wire [`MQR_NOISE_W-1:0] noise_wr_value,

    input wire rd_en,
    input wire [`MQR_PORT_W+`MQR_EST_SLOT_W+`MQR_CRS_IDX_W-1:0] rd_addr,
    output wire [NUM_ANTENNAS*`MQR_RE_W-1:0] rd_data,
    output reg [NUM_ANTENNAS*`MQR_EXP_W-1:0] rd_exp_reg,
    output reg [`MQR_NOISE_W-1:0] rd_noise_reg
);

  localparam integer NA = NUM_ANTENNAS;
  localparam integer DEPTH = `MQR_MAX_PORTS * 4 * 200;
  localparam integer ADDR_W = 12;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer ENTRIES = 2 * 4;

  function [ADDR_W-1:0] row_of;
    input [`MQR_PORT_W-1:0] port;
    input [`MQR_EST_SLOT_W-1:0] slot;
    input [`MQR_CRS_IDX_W-1:0] m;
    reg [3:0] block;
    begin
      block  = {port, slot};
      row_of = {1'b0, block, 7'd0} + {2'b00, block, 6'd0} + {5'd0, block, 3'd0} + {4'd0, m};
    end
  endfunction

  wire [`MQR_PORT_W-1:0] rd_port = rd_addr[`MQR_EST_SLOT_W+`MQR_CRS_IDX_W+:`MQR_PORT_W];
  wire [`MQR_EST_SLOT_W-1:0] rd_slot = rd_addr[`MQR_CRS_IDX_W+:`MQR_EST_SLOT_W];
  wire [`MQR_CRS_IDX_W-1:0] rd_m = rd_addr[0+:`MQR_CRS_IDX_W];
  wire [ADDR_W-1:0] rd_row = row_of(rd_port, rd_slot, rd_m);
  wire [ADDR_W-1:0] wr_row = row_of(wr_port, wr_slot, wr_m);

  // read pipeline, EST_RD_LATENCY = 3 cycles from rd_en to rd_data:
  //   cycle 0  rd_addr -> row address, registered per macro row (stage 1)
  //   cycle 1  the row registers drive the macros, which register the read
  //   cycle 2  one-hot row select of the macro outputs, registered (stage 3)
  // writes take one register stage per macro row in front of the macros
  localparam integer ROWS = (DEPTH + 127) / 128;
  localparam integer MACRO_W = 64;

  // exponents and noise per port group and slot
  reg [ENTRIES*NA*EXP_W-1:0] exp_table_reg;
  reg [ENTRIES*`MQR_NOISE_W-1:0] noise_table_reg;
  wire [2:0] rd_entry = {rd_port[1], rd_slot};
  wire [2:0] exp_wr_entry = {exp_wr_group, exp_wr_slot};
  wire [2:0] noise_wr_entry = {noise_wr_group, noise_wr_slot};
  wire [31:0] exp_wr_ant_index = {{(32 - `MQR_ANT_W) {1'b0}}, exp_wr_ant};
  reg rd_en_s1_reg;
  reg rd_en_s2_reg;
  reg [NA*EXP_W-1:0] rd_exp_s1_reg;
  reg [NA*EXP_W-1:0] rd_exp_s2_reg;
  reg [`MQR_NOISE_W-1:0] rd_noise_s1_reg;
  reg [`MQR_NOISE_W-1:0] rd_noise_s2_reg;

  always @(posedge clk) begin
    if (exp_wr_en) begin
      exp_table_reg[(exp_wr_entry*NA+exp_wr_ant_index)*EXP_W+:EXP_W] <= exp_wr_value;
    end
    if (noise_wr_en) begin
      noise_table_reg[noise_wr_entry*`MQR_NOISE_W+:`MQR_NOISE_W] <= noise_wr_value;
    end
    rd_en_s1_reg <= rd_en;
    rd_en_s2_reg <= rd_en_s1_reg;
    if (rd_en) begin
      rd_exp_s1_reg   <= exp_table_reg[rd_entry*NA*EXP_W+:NA*EXP_W];
      rd_noise_s1_reg <= noise_table_reg[rd_entry*`MQR_NOISE_W+:`MQR_NOISE_W];
    end
    if (rd_en_s1_reg) begin
      rd_exp_s2_reg   <= rd_exp_s1_reg;
      rd_noise_s2_reg <= rd_noise_s1_reg;
    end
    if (rd_en_s2_reg) begin
      rd_exp_reg   <= rd_exp_s2_reg;
      rd_noise_reg <= rd_noise_s2_reg;
    end
  end

  // per-row address, enable and data registers in front of the macros
  wire [4:0] rd_block = rd_row[ADDR_W-1:7];
  wire [4:0] wr_block = wr_row[ADDR_W-1:7];
  reg [ROWS*7-1:0] raddr_row_reg;
  reg [ROWS-1:0] ren_row_reg;
  reg [ROWS*7-1:0] waddr_row_reg;
  reg [ROWS*`MQR_RE_W-1:0] wdata_row_reg;
  reg [ROWS*NA-1:0] wen_row_reg;

  genvar a;
  genvar r;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row_regs
      localparam [4:0] ROW_ID = r;
      wire rd_here = rd_en && (rd_block == ROW_ID);
      wire wr_here = wr_en && (wr_block == ROW_ID);

      always @(posedge clk) begin
        ren_row_reg[r] <= rd_here;
        if (rd_here) begin
          raddr_row_reg[r*7+:7] <= rd_row[6:0];
        end
        if (wr_here) begin
          waddr_row_reg[r*7+:7] <= wr_row[6:0];
          wdata_row_reg[r*`MQR_RE_W+:`MQR_RE_W] <= wr_data;
        end
      end

      for (a = 0; a < NA; a = a + 1) begin : g_wen
        always @(posedge clk) begin
          wen_row_reg[r*NA+a] <= wr_here && (wr_ant == a);
        end
      end
    end
  endgenerate

  // macros, one row of 128 words per 128 addresses, one column per antenna;
  // the select of the macro outputs is a registered one-hot copy per antenna
  generate
    for (a = 0; a < NA; a = a + 1) begin : g_antenna
      wire [ROWS*MACRO_W-1:0] row_rdata;
      reg [ROWS-1:0] sel_row_reg;
      reg [`MQR_RE_W-1:0] rd_data_reg;
      reg [`MQR_RE_W-1:0] selected;
      integer k;

      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (wen_row_reg[r*NA+a]),
            .waddr_in (waddr_row_reg[r*7+:7]),
            .wdata_in ({{(MACRO_W - `MQR_RE_W) {1'b0}}, wdata_row_reg[r*`MQR_RE_W+:`MQR_RE_W]}),
            .wmask_in ({MACRO_W{1'b1}}),
            .ren_in   (ren_row_reg[r]),
            .raddr_in (raddr_row_reg[r*7+:7]),
            .rdata_out(row_rdata[r*MACRO_W+:MACRO_W])
        );
      end

      always @(*) begin
        selected = {`MQR_RE_W{1'b0}};
        for (k = 0; k < ROWS; k = k + 1) begin
          selected = selected | (row_rdata[k*MACRO_W+:`MQR_RE_W] & {`MQR_RE_W{sel_row_reg[k]}});
        end
      end

      always @(posedge clk) begin
        if (rd_en_s1_reg) begin
          sel_row_reg <= ren_row_reg;
        end
        if (rd_en_s2_reg) begin
          rd_data_reg <= selected;
        end
      end

      assign rd_data[a*`MQR_RE_W+:`MQR_RE_W] = rd_data_reg;
    end
  endgenerate

endmodule
