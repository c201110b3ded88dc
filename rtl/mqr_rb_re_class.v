`include "mqr_defs.vh"

module mqr_rb_re_class (
    input wire [6:0] rb,
    input wire allocated,
    input wire [`MQR_SYM_W-1:0] sym,
    input wire [`MQR_SF_W-1:0] sf,
    input wire cp_ext,
    input wire tdd,
    input wire [`MQR_PORTS_W-1:0] ports,
    input wire [2:0] vshift,
    input wire [6:0] nrb,
    input wire [`MQR_SYM_W-1:0] first_data_sym,

    output wire [11:0] data_mask
);

  localparam integer SC_W = `MQR_SC_W;

  // symbol position
  wire [`MQR_SYM_W-1:0] nsymb = cp_ext ? 4'd6 : 4'd7;
  wire second_slot = (sym >= nsymb);
  wire [`MQR_SYM_W-1:0] l = second_slot ? sym - nsymb : sym;
  wire data_sym = (sym >= first_data_sym);

  // crs positions
  wire group0 = (l == 4'd0) || (l == nsymb - 4'd3);
  wire group1 = (ports == `MQR_PORTS_4) && (l == 4'd1);
  wire [3:0] one_port_sum = ((l == 4'd0) ? 4'd0 : 4'd3) + {1'b0, vshift};
  wire [2:0] one_port_shift = (one_port_sum >= 4'd6) ? one_port_sum[2:0] - 3'd6 : one_port_sum[2:0];
  wire [1:0] vshift_mod3 = (vshift >= 3'd3) ? vshift[1:0] - 2'd3 : vshift[1:0];
  wire one_port = (ports == `MQR_PORTS_1);

  // synchronization and broadcast symbols
  wire sf_sync = (sf == 4'd0) || (sf == 4'd5);
  wire sf_tdd_pss = (sf == 4'd1) || (sf == 4'd6);
  wire fdd_sync = sf_sync && ((sym == nsymb - 4'd2) || (sym == nsymb - 4'd1));
  wire tdd_sync = (sf_sync && (sym == {nsymb[2:0], 1'b0} - 4'd1)) || (sf_tdd_pss && (sym == 4'd2));
  wire pbch = (sf == 4'd0) && (sym >= nsymb) && (sym <= nsymb + 4'd3);
  wire central_sym = (tdd ? tdd_sync : fdd_sync) || pbch;
  wire [SC_W-1:0] center_start = {2'b00, nrb, 2'b00} + {3'b000, nrb, 1'b0} - 11'd36;
  wire [SC_W-1:0] center_end = center_start + 11'd71;
  wire [SC_W-1:0] rb_start = {2'b00, rb, 2'b00} + {1'b0, rb, 3'b000};

  genvar j;
  generate
    for (j = 0; j < 12; j = j + 1) begin : g_sc
      localparam integer MOD6 = j % 6;
      localparam integer MOD3 = j % 3;
      wire [SC_W-1:0] sc = rb_start + j;
      wire crs_one = group0 && (one_port_shift == MOD6[2:0]);
      wire crs_many = (group0 || group1) && (vshift_mod3 == MOD3[1:0]);
      wire crs = one_port ? crs_one : crs_many;
      wire central = central_sym && (sc >= center_start) && (sc <= center_end);
      assign data_mask[j] = allocated && data_sym && !crs && !central;
    end
  endgenerate

endmodule
