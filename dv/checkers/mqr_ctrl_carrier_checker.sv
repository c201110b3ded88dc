`include "mqr_defs.vh"

module mqr_ctrl_carrier_checker (
    input logic clk,
    input logic rst_n,
    input logic input_en_reg,
    input logic idle_reg,
    input logic idle_next,
    input logic push,
    input logic queue_full,
    input logic [2:0] queue_level,
    input logic [2:0] drop_count,
    input logic underrun,
    input logic no_context,
    input logic ctx_grant_hit,
    input logic [`MQR_CTX_W-1:0] ctx_grant_ctx,
    input logic [`MQR_NUM_CTX-1:0] ctx_in_use,
    input logic arb_ctx_free,
    input logic [`MQR_CTX_W-1:0] arb_ctx_free_ctx,
    input logic [`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table
);

  logic [`MQR_NUM_CTX-1:0] owned;

  // contexts handed out by grants and not yet returned
  always_ff @(posedge clk) begin
    if (!rst_n || idle_next) begin
      owned <= '0;
    end else begin
      for (int k = 0; k < `MQR_NUM_CTX; k++) begin
        if (ctx_grant_hit && (int'(ctx_grant_ctx) == k)) begin
          owned[k] <= 1'b1;
        end else if (arb_ctx_free && (int'(arb_ctx_free_ctx) == k)) begin
          owned[k] <= 1'b0;
        end
      end
    end
  end

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= 3'd4);

  a_full_level :
  assert property (@(posedge clk) disable iff (!rst_n) queue_full == (queue_level == 3'd4));

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !queue_full);

  a_drops_bound :
  assert property (@(posedge clk) disable iff (!rst_n) drop_count <= queue_level);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(underrun && no_context));

  a_idle_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) idle_reg |-> !input_en_reg);

  // the table marks a context in use in the cycle its grant is seen
  a_owned_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (owned | (ctx_grant_hit ? (1 << ctx_grant_ctx) : '0)) == ctx_in_use);

  a_idle_frees :
  assert property (@(posedge clk) disable iff (!rst_n) idle_reg |-> ctx_in_use == '0);

  genvar k;
  generate
    for (k = 0; k < `MQR_NUM_CTX; k++) begin : gen_context
      a_grant_free_context :
      assert property (@(posedge clk) disable iff (!rst_n)
                       ctx_grant_hit && (int'(ctx_grant_ctx) == k) |-> !owned[k]);

      a_free_owned_context :
      assert property (@(posedge clk) disable iff (!rst_n)
                       arb_ctx_free && (int'(arb_ctx_free_ctx) == k) && !idle_reg |-> owned[k]);

      a_fields_hold :
      assert property (@(posedge clk) disable iff (!rst_n) owned[k] |-> $stable(
          ctx_table[k*`MQR_CTX_FIELD_W+:`MQR_CTX_FIELD_W]
      ));
    end
  endgenerate

endmodule

bind mqr_ctrl_carrier mqr_ctrl_carrier_checker u_mqr_ctrl_carrier_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .input_en_reg    (input_en_reg),
    .idle_reg        (idle_reg),
    .idle_next       (idle_next),
    .push            (push),
    .queue_full      (queue_full),
    .queue_level     (queue_level),
    .drop_count      (drop_count),
    .underrun        (underrun),
    .no_context      (no_context),
    .ctx_grant_hit   (ctx_grant_hit),
    .ctx_grant_ctx   (ctx_grant_ctx),
    .ctx_in_use      (ctx_in_use),
    .arb_ctx_free    (arb_ctx_free),
    .arb_ctx_free_ctx(arb_ctx_free_ctx),
    .ctx_table       (ctx_table)
);
