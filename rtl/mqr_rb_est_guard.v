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
    input wire [`MQR_CTX_W-1:0] alloc_ctx,
    input wire [`MQR_SYM_W-1:0] alloc_nsym,
    input wire [`MQR_PORTS_W-1:0] alloc_ports,
    input wire alloc_data,
    output wire [`MQR_MAX_PORTS*`MQR_EST_SLOT_W-1:0] alloc_est_slot,

    input wire est_done,
    input wire [`MQR_SYM_W-1:0] est_done_sym,
    input wire [`MQR_CTX_W-1:0] est_done_ctx,
    input wire [`MQR_EST_SLOT_W-1:0] est_done_slot,

    input wire [IDX_W-1:0] head_idx,
    input wire free_entry,
    input wire free_empty,
    output wire head_ready,

    input wire est_release,

    input wire [NUM_ANTENNAS-1:0] lane_leading,
    input wire [NUM_ANTENNAS-1:0] lane_last_valid,
    input wire [NUM_ANTENNAS*`MQR_SYM_W-1:0] lane_last_sym,
    input wire [NUM_ANTENNAS*`MQR_CTX_W-1:0] lane_last_ctx,
    output reg [NUM_ANTENNAS-1:0] lane_block_reg
);

  localparam integer NA = NUM_ANTENNAS;
  localparam integer CTX_W = `MQR_CTX_FIELD_W;
  localparam integer REF_W = 5;
  localparam integer EST_SLOTS = 8;
  // symbols read but not yet released: the read register and output queue (4),
  // the interpolator's skid (2), its stages up to the read stage (4), its
  // release register and the one here
  localparam integer HOLD_DEPTH = 12;
  localparam integer HOLD_PTR_W = 4;
  localparam integer HOLD_LEVEL_W = 4;
  localparam integer HOLD_LAST = HOLD_DEPTH - 1;
  localparam [HOLD_PTR_W-1:0] HOLD_LAST_PTR = HOLD_LAST[HOLD_PTR_W-1:0];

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

  // ordinal of the latest group 0 crs symbol at or before sym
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

  // symbol of the group 0 crs symbol with ordinal 1 to 3
  function [`MQR_SYM_W-1:0] group0_sym;
    input [1:0] ordinal;
    input cp_ext;
    begin
      case (ordinal)
        2'd1: group0_sym = cp_ext ? 4'd3 : 4'd4;
        2'd2: group0_sym = cp_ext ? 4'd6 : 4'd7;
        2'd3: group0_sym = cp_ext ? 4'd9 : 4'd11;
        default: group0_sym = 4'd0;
      endcase
    end
  endfunction

  // slots of a new ring entry
  wire alloc_four = (alloc_ports == `MQR_PORTS_4);
  wire [1:0] alloc_slot0 = group0_slot(alloc_sym, alloc_cp_ext);
  wire [1:0] alloc_slot1 = group1_slot(alloc_sym, alloc_cp_ext, alloc_ctx[0]);

  wire alloc_group0 = crs_group0(alloc_sym, alloc_cp_ext);
  wire alloc_group1 = crs_group1(alloc_sym, alloc_cp_ext, alloc_ports);
  wire alloc_crs = alloc_group0 || alloc_group1;

  assign alloc_est_slot = {
    alloc_four ? alloc_slot1 : 2'd0,
    alloc_four ? alloc_slot1 : 2'd0,
    (alloc_ports != `MQR_PORTS_1) ? alloc_slot0 : 2'd0,
    alloc_slot0
  };

  // taps of group 0: the slot at or before the symbol, the next one, or the one before
  wire [1:0] tap0_next_slot = alloc_slot0 + 2'd1;
  wire tap0_next = (alloc_slot0 != 2'd3) && (group0_sym(tap0_next_slot, alloc_cp_ext) < alloc_nsym);
  wire tap0_between = !alloc_group0 && tap0_next;
  wire tap0_after = !alloc_group0 && !tap0_next && (alloc_slot0 != 2'd0);

  // taps of group 1, whose second crs symbol may lie past the last downlink symbol
  wire [`MQR_SYM_W-1:0] group1_second = alloc_cp_ext ? 4'd7 : 4'd8;
  wire tap1_before = (alloc_sym == 4'd0);
  wire tap1_between = (alloc_sym > 4'd1) && (alloc_sym < group1_second) && (group1_second < alloc_nsym);
  wire tap1_after = (alloc_sym > group1_second);

  // estimate slot k = {group, slot}; references name the present occupant or the next one
  reg [EST_SLOTS-1:0] alloc_ref_now;
  reg [EST_SLOTS-1:0] alloc_ref_next;
  reg [EST_SLOTS-1:0] alloc_self;

  always @(*) begin
    alloc_ref_now = {EST_SLOTS{1'b0}};
    alloc_ref_next = {EST_SLOTS{1'b0}};
    alloc_self = {EST_SLOTS{1'b0}};
    if (alloc_group0) begin
      alloc_self[{1'b0, alloc_slot0}] = 1'b1;
    end
    if (alloc_group1) begin
      alloc_self[{1'b1, alloc_slot1}] = 1'b1;
    end
    if (alloc_data) begin
      alloc_ref_now[{1'b0, alloc_slot0}] = 1'b1;
      if (tap0_between) begin
        alloc_ref_next[{1'b0, tap0_next_slot}] = 1'b1;
      end
      if (tap0_after) begin
        alloc_ref_now[{1'b0, alloc_slot0-2'd1}] = 1'b1;
      end
      if (alloc_four) begin
        if (tap1_before) begin
          alloc_ref_next[{1'b1, alloc_ctx[0], 1'b0}] = 1'b1;
        end else begin
          alloc_ref_now[{1'b1, alloc_slot1}] = 1'b1;
        end
        if (tap1_between) begin
          alloc_ref_next[{1'b1, alloc_ctx[0], 1'b1}] = 1'b1;
        end
        if (tap1_after) begin
          alloc_ref_now[{1'b1, alloc_ctx[0], 1'b0}] = 1'b1;
        end
      end
    end
    alloc_ref_now = alloc_ref_now | alloc_self;
  end

  // ring entries: references, the estimates to wait for and the slot occupied
  reg [ SLOTS*EST_SLOTS-1:0] entry_ref_reg;
  reg [ SLOTS*EST_SLOTS-1:0] entry_need_reg;
  reg [ SLOTS*EST_SLOTS-1:0] entry_self_reg;
  reg [SLOTS*`MQR_CTX_W-1:0] entry_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_ref_reg  <= {(SLOTS * EST_SLOTS) {1'b0}};
      entry_need_reg <= {(SLOTS * EST_SLOTS) {1'b0}};
      entry_self_reg <= {(SLOTS * EST_SLOTS) {1'b0}};
    end else if (alloc) begin
      entry_ref_reg[alloc_idx*EST_SLOTS+:EST_SLOTS]  <= alloc_ref_now | alloc_ref_next;
      entry_need_reg[alloc_idx*EST_SLOTS+:EST_SLOTS] <= alloc_ref_next | alloc_self;
      entry_self_reg[alloc_idx*EST_SLOTS+:EST_SLOTS] <= alloc_self;
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      entry_ctx_reg[alloc_idx*`MQR_CTX_W+:`MQR_CTX_W] <= alloc_ctx;
    end
  end

  wire [EST_SLOTS-1:0] head_ref = entry_ref_reg[head_idx*EST_SLOTS+:EST_SLOTS];
  wire [EST_SLOTS-1:0] free_ref = (free_entry && free_empty) ? head_ref : {EST_SLOTS{1'b0}};
  wire [EST_SLOTS-1:0] free_self = free_entry ? entry_self_reg[head_idx*EST_SLOTS+:EST_SLOTS] : {EST_SLOTS{1'b0}};
  wire [EST_SLOTS-1:0] alloc_take = alloc ? alloc_self : {EST_SLOTS{1'b0}};
  wire [EST_SLOTS-1:0] alloc_now = alloc ? alloc_ref_now : {EST_SLOTS{1'b0}};
  wire [EST_SLOTS-1:0] alloc_next = alloc ? alloc_ref_next : {EST_SLOTS{1'b0}};

  // references of read symbols, held until the interpolator has read their estimates
  reg release_reg;
  reg [HOLD_DEPTH*EST_SLOTS-1:0] hold_ref_reg;
  reg [HOLD_PTR_W-1:0] hold_wr_reg;
  reg [HOLD_PTR_W-1:0] hold_rd_reg;
  reg [HOLD_LEVEL_W-1:0] hold_level_reg;

  wire hold_push = free_entry && !free_empty;
  wire hold_pop = release_reg && (hold_level_reg != {HOLD_LEVEL_W{1'b0}});
  reg [EST_SLOTS-1:0] release_ref;
  integer h;

  always @(*) begin
    release_ref = {EST_SLOTS{1'b0}};
    for (h = 0; h < HOLD_DEPTH; h = h + 1) begin
      if (hold_pop && (hold_rd_reg == h[HOLD_PTR_W-1:0])) begin
        release_ref = hold_ref_reg[h*EST_SLOTS+:EST_SLOTS];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      release_reg    <= 1'b0;
      hold_wr_reg    <= {HOLD_PTR_W{1'b0}};
      hold_rd_reg    <= {HOLD_PTR_W{1'b0}};
      hold_level_reg <= {HOLD_LEVEL_W{1'b0}};
    end else begin
      release_reg <= est_release;
      if (hold_push) begin
        hold_wr_reg <= (hold_wr_reg == HOLD_LAST_PTR) ? {HOLD_PTR_W{1'b0}} : hold_wr_reg + 1'b1;
      end
      if (hold_pop) begin
        hold_rd_reg <= (hold_rd_reg == HOLD_LAST_PTR) ? {HOLD_PTR_W{1'b0}} : hold_rd_reg + 1'b1;
      end
      hold_level_reg <= hold_level_reg + {{(HOLD_LEVEL_W - 1) {1'b0}}, hold_push} -
          {{(HOLD_LEVEL_W - 1) {1'b0}}, hold_pop};
    end
  end

  always @(posedge clk) begin
    for (h = 0; h < HOLD_DEPTH; h = h + 1) begin
      if (hold_push && (hold_wr_reg == h[HOLD_PTR_W-1:0])) begin
        hold_ref_reg[h*EST_SLOTS+:EST_SLOTS] <= head_ref;
      end
    end
  end

  // occupants of the estimate slots while their ring entries are unread
  reg [EST_SLOTS-1:0] occ_valid_reg;
  reg [EST_SLOTS-1:0] occ_done_reg;
  reg [EST_SLOTS*`MQR_CTX_W-1:0] occ_ctx_reg;
  reg [EST_SLOTS*`MQR_SYM_W-1:0] occ_sym_reg;
  reg [EST_SLOTS-1:0] done_hit;

  integer k;
  always @(*) begin
    for (k = 0; k < EST_SLOTS; k = k + 1) begin
      done_hit[k] = est_done && occ_valid_reg[k] && !occ_done_reg[k] &&
          (occ_ctx_reg[k*`MQR_CTX_W+:`MQR_CTX_W] == est_done_ctx) &&
          (occ_sym_reg[k*`MQR_SYM_W+:`MQR_SYM_W] == est_done_sym) &&
          (k[`MQR_EST_SLOT_W-1:0] == est_done_slot);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      occ_valid_reg <= {EST_SLOTS{1'b0}};
      occ_done_reg  <= {EST_SLOTS{1'b0}};
    end else begin
      occ_valid_reg <= (occ_valid_reg & ~free_self) | alloc_take;
      occ_done_reg  <= (occ_done_reg | done_hit) & ~alloc_take & ~free_self;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < EST_SLOTS; k = k + 1) begin
      if (alloc_take[k]) begin
        occ_ctx_reg[k*`MQR_CTX_W+:`MQR_CTX_W] <= alloc_ctx;
        occ_sym_reg[k*`MQR_SYM_W+:`MQR_SYM_W] <= alloc_sym;
      end
    end
  end

  // reference counts per estimate slot: naming the occupant, and naming the next one,
  // which become references to the occupant when it is taken; a read symbol's
  // references stay in the first count until its release
  reg [EST_SLOTS*REF_W-1:0] ref_now_reg;
  reg [EST_SLOTS*REF_W-1:0] ref_next_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ref_now_reg  <= {(EST_SLOTS * REF_W) {1'b0}};
      ref_next_reg <= {(EST_SLOTS * REF_W) {1'b0}};
    end else begin
      for (k = 0; k < EST_SLOTS; k = k + 1) begin
        ref_now_reg[k*REF_W+:REF_W] <= (alloc_take[k] ? ref_next_reg[k*REF_W+:REF_W] : ref_now_reg[k*REF_W+:REF_W]) +
            {{(REF_W - 1) {1'b0}}, alloc_now[k]} - {{(REF_W - 1) {1'b0}}, free_ref[k]} -
            {{(REF_W - 1) {1'b0}}, release_ref[k]};
        ref_next_reg[k*REF_W+:REF_W] <= (alloc_take[k] ? {REF_W{1'b0}} : ref_next_reg[k*REF_W+:REF_W]) +
            {{(REF_W - 1) {1'b0}}, alloc_next[k]};
      end
    end
  end

  // estimates of every ring entry, registered, so the head waits two cycles after est_done
  reg [SLOTS*EST_SLOTS-1:0] entry_met;
  reg [SLOTS-1:0] entry_ready_reg;
  integer i;

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      for (k = 0; k < EST_SLOTS; k = k + 1) begin
        entry_met[i*EST_SLOTS+k] = occ_valid_reg[k] && occ_done_reg[k] &&
            (occ_ctx_reg[k*`MQR_CTX_W+:`MQR_CTX_W] == entry_ctx_reg[i*`MQR_CTX_W+:`MQR_CTX_W]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_ready_reg <= {SLOTS{1'b0}};
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        entry_ready_reg[i] <= !(alloc && (alloc_idx == i[IDX_W-1:0])) &&
            ((entry_need_reg[i*EST_SLOTS+:EST_SLOTS] & ~entry_met[i*EST_SLOTS+:EST_SLOTS]) == {EST_SLOTS{1'b0}});
      end
    end
  end

  assign head_ready = entry_ready_reg[head_idx];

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
      wire referenced = (ref_now_reg[next_ref*REF_W+:REF_W] != {REF_W{1'b0}});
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
