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

  // exponents and noise per port group and slot
  reg [ENTRIES*NA*EXP_W-1:0] exp_table_reg;
  reg [ENTRIES*`MQR_NOISE_W-1:0] noise_table_reg;
  wire [2:0] rd_entry = {rd_port[1], rd_slot};
  wire [2:0] exp_wr_entry = {exp_wr_group, exp_wr_slot};
  wire [2:0] noise_wr_entry = {noise_wr_group, noise_wr_slot};
  wire [31:0] exp_wr_ant_index = {{(32 - `MQR_ANT_W) {1'b0}}, exp_wr_ant};

  always @(posedge clk) begin
    if (exp_wr_en) begin
      exp_table_reg[(exp_wr_entry*NA+exp_wr_ant_index)*EXP_W+:EXP_W] <= exp_wr_value;
    end
    if (noise_wr_en) begin
      noise_table_reg[noise_wr_entry*`MQR_NOISE_W+:`MQR_NOISE_W] <= noise_wr_value;
    end
    if (rd_en) begin
      rd_exp_reg   <= exp_table_reg[rd_entry*NA*EXP_W+:NA*EXP_W];
      rd_noise_reg <= noise_table_reg[rd_entry*`MQR_NOISE_W+:`MQR_NOISE_W];
    end
  end

  genvar a;
  generate
    for (a = 0; a < NA; a = a + 1) begin : g_antenna
      mqr_ram_2p #(
          .DEPTH(DEPTH),
          .WIDTH(`MQR_RE_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en && (wr_ant == a)),
          .wr_addr(wr_row),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_row),
          .rd_data(rd_data[a*`MQR_RE_W+:`MQR_RE_W])
      );
    end
  endgenerate

endmodule
