`include "mqr_defs.vh"

module mqr_ctrl_queue_checker (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     clear,
    input logic                                     idle,
    input logic                                     live,
    input logic                                     push_valid,
    input logic [             `MQR_CTX_FIELD_W-1:0] push_desc,
    input logic                                     full,
    input logic [                              2:0] level,
    input logic                                     sf_req,
    input logic [                    `MQR_SF_W-1:0] sf_num,
    input logic                                     grant_valid,
    input logic                                     grant_hit,
    input logic [                   `MQR_CTX_W-1:0] grant_ctx,
    input logic [`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,
    input logic [                 `MQR_NUM_CTX-1:0] ctx_in_use,
    input logic                                     ctx_free,
    input logic [                   `MQR_CTX_W-1:0] ctx_free_idx,
    input logic [                              2:0] drop_count,
    input logic                                     underrun,
    input logic                                     no_context
);

  localparam int DEPTH = 4;
  localparam int NCTX = `MQR_NUM_CTX;
  localparam int FIELD_W = `MQR_CTX_FIELD_W;
`ifdef FORMAL
  // the proof follows the subframe field and four payload bits of each entry
  localparam int CHECK_W = 8;
`else
  localparam int CHECK_W = FIELD_W;
`endif

  // reference queue, entry 0 at the head
  logic [DEPTH-1:0][FIELD_W-1:0] model_entry;
  logic [2:0] model_level;
  logic model_req;
  logic [`MQR_SF_W-1:0] model_req_sf;
  logic [NCTX-1:0] model_use;
  logic [`MQR_CTX_W-1:0] model_next;
  logic [NCTX-1:0][FIELD_W-1:0] model_table;
  logic model_grant_valid;
  logic model_grant_hit;
  logic [`MQR_CTX_W-1:0] model_grant_ctx;
  logic [NCTX-1:0] use_at_decision;
  logic checking;

  // decision of the reference
  logic decide;
  logic stop_found;
  logic [2:0] stop_pos;
  logic matched;
  logic free_found;
  logic [`MQR_CTX_W-1:0] free_idx;
  logic hit;
  logic [2:0] drops;
  logic [2:0] pops;
  logic push;

  always_comb begin
    decide = model_req && live;
    stop_found = 1'b0;
    stop_pos = 3'd0;
    matched = 1'b0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      // five bits, because a 32-bit remainder multiplied the proof's logic tenfold
      logic [4:0] distance;
      distance = (5'(model_req_sf) + 5'd10 - 5'(`MQR_CTX_SF(model_entry[i]))) % 5'd10;
      if (i < model_level && !(distance >= 1 && distance <= 5)) begin
        stop_found = 1'b1;
        stop_pos = 3'(i);
        matched = (distance == 0);
      end
    end
    matched = decide && stop_found && matched;

    free_found = 1'b0;
    free_idx = '0;
    for (int k = NCTX - 1; k >= 0; k--) begin
      logic [`MQR_CTX_W-1:0] candidate;
      candidate = model_next + `MQR_CTX_W'(k);
      if (!model_use[candidate]) begin
        free_found = 1'b1;
        free_idx = candidate;
      end
    end
    hit = matched && free_found;

    drops = !decide ? 3'd0 : stop_found ? stop_pos : model_level;
    pops = drops + 3'(matched);
    push = push_valid && model_level != 3'(DEPTH);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_level <= '0;
      model_req <= 1'b0;
      model_req_sf <= '0;
      model_use <= '0;
      model_next <= '0;
      model_grant_valid <= 1'b0;
      model_grant_hit <= 1'b0;
      model_grant_ctx <= '0;
      use_at_decision <= '0;
      for (int k = 0; k < NCTX; k++) model_table[k] <= '0;
    end else begin
      logic [DEPTH-1:0][FIELD_W-1:0] kept;
      logic [2:0] kept_level;
      kept_level = model_level - pops;
      for (int i = 0; i < DEPTH; i++) begin
        kept[i] = (i + int'(pops) < DEPTH) ? model_entry[i+int'(pops)] : '0;
      end
      if (push) kept[kept_level[1:0]] = push_desc;
      for (int i = 0; i < DEPTH; i++) model_entry[i] <= kept[i];
      model_level <= clear ? 3'd0 : kept_level + 3'(push);

      model_req <= sf_req;
      model_req_sf <= sf_num;
      model_grant_valid <= model_req;
      model_grant_hit <= hit;
      model_grant_ctx <= hit ? free_idx : '0;
      use_at_decision <= model_use;

      if (hit) model_table[free_idx] <= model_entry[stop_pos[1:0]];
      if (idle) begin
        model_use  <= '0;
        model_next <= '0;
      end else begin
        for (int k = 0; k < NCTX; k++) begin
          if (hit && free_idx == `MQR_CTX_W'(k)) model_use[k] <= 1'b1;
          else if (ctx_free && ctx_free_idx == `MQR_CTX_W'(k)) model_use[k] <= 1'b0;
        end
        if (hit) model_next <= free_idx + 1'b1;
      end
    end
  end

  // the reference starts with the design at the first reset
  always_ff @(posedge clk) begin
    if (!rst_n) checking <= 1'b1;
  end

  wire check = checking && rst_n;

  // conservation and order: level, drops and every popped entry agree
  a_level: assert property (@(posedge clk) !check || (level == model_level && full == (model_level == 3'd4)));
  a_drops: assert property (@(posedge clk) !check || (drop_count == drops && underrun == (decide && !stop_found) && no_context == (matched && !free_found)));

  // each request is answered two cycles later
  a_grant: assert property (@(posedge clk) !check || (grant_valid == model_grant_valid && grant_hit == model_grant_hit && grant_ctx == model_grant_ctx));

  // exclusive ownership: a grant names a context that was free at its decision
  a_grant_free: assert property (@(posedge clk) !check || !grant_hit || !use_at_decision[grant_ctx]);
  a_in_use: assert property (@(posedge clk) !check || ctx_in_use == model_use);

  // exclusive ownership at the ports: a granted context is owned until it is
  // freed or the carrier goes idle, and an owned context is never granted
  logic [NCTX-1:0] owned;
  always_ff @(posedge clk) begin
    if (!rst_n || idle) begin
      owned <= '0;
    end else begin
      for (int k = 0; k < NCTX; k++) begin
        if (ctx_free && ctx_free_idx == `MQR_CTX_W'(k)) owned[k] <= 1'b0;
        else if (grant_hit && grant_ctx == `MQR_CTX_W'(k)) owned[k] <= 1'b1;
      end
    end
  end
  a_grant_owner: assert property (@(posedge clk) !check || !grant_hit || !owned[grant_ctx]);
`ifndef FORMAL
  for (genvar g = 0; g < NCTX; g++) begin : g_owner
    wire granted = grant_hit && grant_ctx == `MQR_CTX_W'(g);
    wire released = (ctx_free && ctx_free_idx == `MQR_CTX_W'(g)) || idle;
    a_owner_seq: assert property (@(posedge clk) disable iff (!check) granted && !released |=> !granted until_with released);
  end
`endif

  // a context in use keeps the entry it was granted
  for (genvar g = 0; g < NCTX; g++) begin : g_table
    a_table: assert property (@(posedge clk) !check || !model_use[g] || ctx_table[g*FIELD_W+:CHECK_W] == model_table[g][CHECK_W-1:0]);
  end

  // inputs: the carrier is idle only with its input disabled and live only
  // with it enabled
`ifdef FORMAL
  m_idle_live: assume property (@(posedge clk) !(idle && live));
`else
  a_idle_live: assert property (@(posedge clk) !check || !(idle && live));
`endif

  // inputs: subframe numbers 0 to 9, as the timer and the descriptor check give them
`ifdef FORMAL
  m_sf_num: assume property (@(posedge clk) !sf_req || sf_num < 4'd10);
  m_push_sf: assume property (@(posedge clk) !push_valid || `MQR_CTX_SF(push_desc) < 4'd10);
`else
  a_sf_num: assert property (@(posedge clk) !check || !sf_req || sf_num < 4'd10);
  a_push_sf: assert property (@(posedge clk) !check || !push_valid || `MQR_CTX_SF(push_desc) < 4'd10);
`endif

`ifdef FORMAL
  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  m_reset: assume property (@(posedge clk) started || !rst_n);

`endif

endmodule

bind mqr_ctrl_queue mqr_ctrl_queue_checker u_queue_checker (.*);
