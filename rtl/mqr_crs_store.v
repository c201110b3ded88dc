`include "mqr_defs.vh"

module mqr_crs_store #(
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire wr_en,
    input wire [`MQR_ANT_W-1:0] wr_ant,
    input wire [`MQR_PORT_W-1:0] wr_port,
    input wire [`MQR_EST_SLOT_W-1:0] wr_slot,
    input wire [`MQR_CRS_IDX_W-1:0] wr_m,
    input wire [`MQR_EST_RE_W-1:0] wr_data,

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
    output wire [NUM_ANTENNAS*`MQR_EST_RE_W-1:0] rd_data,
    output reg [NUM_ANTENNAS*`MQR_EXP_W-1:0] rd_exp_reg,
    output reg [`MQR_NOISE_W-1:0] rd_noise_reg
);

  localparam integer NA = NUM_ANTENNAS;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer RE_W = `MQR_EST_RE_W;
  localparam integer IDX_W = `MQR_CRS_IDX_W;
  localparam integer BANK_W = 1 + `MQR_EST_SLOT_W;
  localparam integer NUM_BANKS = 1 << BANK_W;
  localparam integer ENTRIES = NUM_BANKS;
  // a bank holds the two ports of its group, one array per port and antenna
  localparam integer BANK_PORTS = 2;
  localparam integer ARRAYS = NUM_BANKS * BANK_PORTS;
  localparam integer ARRAY_DEPTH = 1 << IDX_W;
  localparam integer MACRO_256X64 = 6;

  wire [`MQR_PORT_W-1:0] rd_port = rd_addr[`MQR_EST_SLOT_W+IDX_W+:`MQR_PORT_W];
  wire [`MQR_EST_SLOT_W-1:0] rd_slot = rd_addr[IDX_W+:`MQR_EST_SLOT_W];
  wire [IDX_W-1:0] rd_m = rd_addr[0+:IDX_W];

  // bank {port group, slot}
  wire [BANK_W-1:0] rd_bank = {rd_port[1], rd_slot};
  wire [BANK_W-1:0] wr_bank = {wr_port[1], wr_slot};

  // read pipeline, three cycles from rd_en to rd_data:
  //   cycle 0  address registered per bank
  //   cycle 1  the bank's arrays read
  //   cycle 2  one-hot select of the array outputs, registered
  reg rd_en_s1_reg;
  reg rd_en_s2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_en_s1_reg <= 1'b0;
      rd_en_s2_reg <= 1'b0;
    end else begin
      rd_en_s1_reg <= rd_en;
      rd_en_s2_reg <= rd_en_s1_reg;
    end
  end

  // exponents and noise per port group and slot
  reg [ENTRIES*NA*EXP_W-1:0] exp_table_reg;
  reg [ENTRIES*`MQR_NOISE_W-1:0] noise_table_reg;
  wire [BANK_W-1:0] exp_wr_entry = {exp_wr_group, exp_wr_slot};
  wire [BANK_W-1:0] noise_wr_entry = {noise_wr_group, noise_wr_slot};
  wire [31:0] exp_wr_ant_index = {{(32 - `MQR_ANT_W) {1'b0}}, exp_wr_ant};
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
    if (rd_en) begin
      rd_exp_s1_reg   <= exp_table_reg[rd_bank*NA*EXP_W+:NA*EXP_W];
      rd_noise_s1_reg <= noise_table_reg[rd_bank*`MQR_NOISE_W+:`MQR_NOISE_W];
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

  // per-bank address, enable and data registers in front of the arrays
  reg [NUM_BANKS*IDX_W-1:0] addr_bank_reg;
  reg [NUM_BANKS*RE_W-1:0] wdata_bank_reg;
  reg [ARRAYS-1:0] ren_array_reg;
  reg [ARRAYS*NA-1:0] wen_array_reg;
  reg [ARRAYS-1:0] sel_array_reg;
  wire [NUM_BANKS-1:0] bank_read;
  wire [NUM_BANKS-1:0] bank_write;

  genvar a;
  genvar b;
  genvar p;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = b;
      wire rd_here = rd_en && (rd_bank == BANK_ID);
      wire wr_here = wr_en && (wr_bank == BANK_ID);

      // A write takes the bank's address ahead of a read. The two never meet
      // in one bank in normal operation, so such a read returns undefined data.
      always @(posedge clk) begin
        if (wr_here) begin
          addr_bank_reg[b*IDX_W+:IDX_W] <= wr_m;
          wdata_bank_reg[b*RE_W+:RE_W]  <= wr_data;
        end else if (rd_here) begin
          addr_bank_reg[b*IDX_W+:IDX_W] <= rd_m;
        end
      end

      for (p = 0; p < BANK_PORTS; p = p + 1) begin : g_port
        localparam integer ARRAY_ID = b * BANK_PORTS + p;

        always @(posedge clk) begin
          if (!rst_n) begin
            ren_array_reg[ARRAY_ID] <= 1'b0;
          end else begin
            ren_array_reg[ARRAY_ID] <= rd_here && (rd_port[0] == p);
          end
        end

        for (a = 0; a < NA; a = a + 1) begin : g_wen
          always @(posedge clk) begin
            if (!rst_n) begin
              wen_array_reg[ARRAY_ID*NA+a] <= 1'b0;
            end else begin
              wen_array_reg[ARRAY_ID*NA+a] <= wr_here && (wr_port[0] == p) && (wr_ant == a);
            end
          end
        end
      end

      assign bank_read[b]  = |ren_array_reg[b*BANK_PORTS+:BANK_PORTS];
      assign bank_write[b] = |wen_array_reg[b*BANK_PORTS*NA+:BANK_PORTS*NA];
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en_s1_reg) begin
      sel_array_reg <= ren_array_reg;
    end
  end

  // arrays, one single-port macro per bank, port and antenna
  generate
    for (a = 0; a < NA; a = a + 1) begin : g_antenna
      wire [ARRAYS*RE_W-1:0] array_rdata;
      reg [RE_W-1:0] selected;
      reg [RE_W-1:0] rd_data_reg;
      integer k;

      for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
        for (p = 0; p < BANK_PORTS; p = p + 1) begin : g_port
          localparam integer ARRAY_ID = b * BANK_PORTS + p;
          wire write = wen_array_reg[ARRAY_ID*NA+a];

          mqr_ram_sp #(
              .DEPTH(ARRAY_DEPTH),
              .WIDTH(RE_W),
              .MACRO(MACRO_256X64)
          ) u_ram (
              .clk  (clk),
              .en   (write || ren_array_reg[ARRAY_ID]),
              .we   (write),
              .addr (addr_bank_reg[b*IDX_W+:IDX_W]),
              .wdata(wdata_bank_reg[b*RE_W+:RE_W]),
              .rdata(array_rdata[ARRAY_ID*RE_W+:RE_W])
          );
        end
      end

      always @(*) begin
        selected = {RE_W{1'b0}};
        for (k = 0; k < ARRAYS; k = k + 1) begin
          selected = selected | (array_rdata[k*RE_W+:RE_W] & {RE_W{sel_array_reg[k]}});
        end
      end

      always @(posedge clk) begin
        if (rd_en_s2_reg) begin
          rd_data_reg <= selected;
        end
      end

      assign rd_data[a*RE_W+:RE_W] = rd_data_reg;
    end
  endgenerate

endmodule
