`include "mqr_defs.vh"

module mqr_rb_est_guard #(
    parameter integer NUM_ANTENNAS = 4,
    parameter integer SLOTS = 8,
    parameter integer IDX_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire cfg_cp_ext,
    input wire [`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,

    input wire alloc,
    input wire [IDX_W-1:0] alloc_idx,
    input wire [`MQR_SYM_W-1:0] alloc_sym,
    input wire alloc_cp_ext,
    input wire alloc_ctx_low,
    input wire [`MQR_PORTS_W-1:0] alloc_ports,
    input wire alloc_data,
    output wire alloc_crs,
    output wire [`MQR_MAX_PORTS*`MQR_EST_SLOT_W-1:0] alloc_est_slot,

    input wire free_entry,
    input wire [IDX_W-1:0] free_idx,

    input wire [NUM_ANTENNAS-1:0] lane_leading,
    input wire [NUM_ANTENNAS-1:0] lane_last_valid,
    input wire [NUM_ANTENNAS*`MQR_SYM_W-1:0] lane_last_sym,
    input wire [NUM_ANTENNAS*`MQR_CTX_W-1:0] lane_last_ctx,
    output reg [NUM_ANTENNAS-1:0] lane_block_reg
);

  localparam integer NA = NUM_ANTENNAS;
  localparam integer CTX_W = `MQR_CTX_FIELD_W;
  localparam integer REF_W = 4;

  function crs_group0;
    input [`MQR_SYM_W-1:0] sym;
    input cp_ext;
    begin
      if (cp_ext) begin
        crs_group0 = (sym == 4'd0) || (sym == 4'd3) || (sym == 4'd6) || (sym == 4'd9);
      end else begin
        crs_group0 = (sym == 4'd0) || (sym == 4'd4) || (sym == 4'd7) || (sym == 4'd11);
      end
    end
  endfunction

  function crs_group1;
    input [`MQR_SYM_W-1:0] sym;
    input cp_ext;
    input [`MQR_PORTS_W-1:0] ports;
    begin
      crs_group1 = (ports == `MQR_PORTS_4) && ((sym == 4'd1) || (sym == (cp_ext ? 4'd7 : 4'd8)));
    end
  endfunction

  // slot of the latest group 0 crs symbol at or before sym
  function [1:0] group0_slot;
    input [`MQR_SYM_W-1:0] sym;
    input cp_ext;
    begin
      if (cp_ext) begin
        group0_slot = (sym < 4'd3) ? 2'd0 : (sym < 4'd6) ? 2'd1 : (sym < 4'd9) ? 2'd2 : 2'd3;
      end else begin
        group0_slot = (sym < 4'd4) ? 2'd0 : (sym < 4'd7) ? 2'd1 : (sym < 4'd11) ? 2'd2 : 2'd3;
      end
    end
  endfunction

  function [1:0] group1_slot;
    input [`MQR_SYM_W-1:0] sym;
    input cp_ext;
    input ctx_low;
    begin
      group1_slot = {ctx_low, (sym >= (cp_ext ? 4'd7 : 4'd8))};
    end
  endfunction

  // slots of a new ring entry
  wire alloc_four = (alloc_ports == `MQR_PORTS_4);
  wire [1:0] alloc_slot0 = group0_slot(alloc_sym, alloc_cp_ext);
  wire [1:0] alloc_slot1 = group1_slot(alloc_sym, alloc_cp_ext, alloc_ctx_low);

  wire alloc_group0 = crs_group0(alloc_sym, alloc_cp_ext);
  wire alloc_group1 = crs_group1(alloc_sym, alloc_cp_ext, alloc_ports);

  assign alloc_crs = alloc_group0 || alloc_group1;
  assign alloc_est_slot = {
    alloc_four ? alloc_slot1 : 2'd0,
    alloc_four ? alloc_slot1 : 2'd0,
    (alloc_ports != `MQR_PORTS_1) ? alloc_slot0 : 2'd0,
    alloc_slot0
  };

  // references held by the unread entries
  reg [SLOTS-1:0] entry_ref0_reg;
  reg [SLOTS-1:0] entry_ref1_reg;
  reg [SLOTS*2-1:0] entry_slot0_reg;
  reg [SLOTS*2-1:0] entry_slot1_reg;
  reg [8*REF_W-1:0] ref_count_reg;
  reg [7:0] ref_inc;
  reg [7:0] ref_dec;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_ref0_reg <= {SLOTS{1'b0}};
      entry_ref1_reg <= {SLOTS{1'b0}};
    end else if (alloc) begin
      entry_ref0_reg[alloc_idx] <= alloc_data;
      entry_ref1_reg[alloc_idx] <= alloc_data && alloc_four;
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      entry_slot0_reg[alloc_idx*2+:2] <= alloc_slot0;
      entry_slot1_reg[alloc_idx*2+:2] <= alloc_slot1;
    end
  end

  always @(*) begin
    ref_inc = 8'd0;
    ref_dec = 8'd0;
    if (alloc && alloc_data) begin
      ref_inc[{1'b0, alloc_slot0}] = 1'b1;
      if (alloc_four) begin
        ref_inc[{1'b1, alloc_slot1}] = 1'b1;
      end
    end
    if (free_entry && entry_ref0_reg[free_idx]) begin
      ref_dec[{1'b0, entry_slot0_reg[free_idx*2+:2]}] = 1'b1;
    end
    if (free_entry && entry_ref1_reg[free_idx]) begin
      ref_dec[{1'b1, entry_slot1_reg[free_idx*2+:2]}] = 1'b1;
    end
  end

  integer r;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ref_count_reg <= {(8 * REF_W) {1'b0}};
    end else begin
      for (r = 0; r < 8; r = r + 1) begin
        ref_count_reg[r*REF_W+:REF_W] <= ref_count_reg[r*REF_W+:REF_W] +
            {{(REF_W - 1) {1'b0}}, ref_inc[r]} - {{(REF_W - 1) {1'b0}}, ref_dec[r]};
      end
    end
  end

  // next symbol of each lane, registered because the lane stays busy one cycle past its first bin
  genvar g;
  generate
    for (g = 0; g < NA; g = g + 1) begin : g_lane
      wire [`MQR_SYM_W-1:0] lane_sym = lane_last_sym[g*`MQR_SYM_W+:`MQR_SYM_W];
      wire [`MQR_CTX_W-1:0] lane_ctx_sel = lane_last_ctx[g*`MQR_CTX_W+:`MQR_CTX_W];
      wire [CTX_W-1:0] lane_ctx = ctx_table[lane_ctx_sel*CTX_W+:CTX_W];
      wire same_subframe = lane_last_valid[g] && ((lane_sym + 4'd1) < `MQR_CTX_NSYM(lane_ctx));
      wire [`MQR_SYM_W-1:0] next_sym = same_subframe ? lane_sym + 4'd1 : 4'd0;
      wire [`MQR_PORTS_W-1:0] next_ports = same_subframe ? `MQR_CTX_PORTS(lane_ctx) : `MQR_PORTS_1;
      wire next_group0 = crs_group0(next_sym, cfg_cp_ext);
      wire next_group1 = crs_group1(next_sym, cfg_cp_ext, next_ports);
      wire [1:0] next_slot0 = group0_slot(next_sym, cfg_cp_ext);
      wire [1:0] next_slot1 = group1_slot(next_sym, cfg_cp_ext, lane_ctx_sel[0]);
      wire [2:0] next_ref = next_group0 ? {1'b0, next_slot0} : {1'b1, next_slot1};
      wire referenced = (ref_count_reg[next_ref*REF_W+:REF_W] != {REF_W{1'b0}});
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          lane_block_reg[g] <= 1'b0;
        end else begin
          lane_block_reg[g] <= lane_leading[g] && (next_group0 || next_group1) && referenced;
        end
      end
    end
  endgenerate

endmodule
