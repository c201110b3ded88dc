`include "mqr_defs.vh"

module mqr_ip_taps #(
    parameter integer B_W = 27
) (
    input wire cp_ext,
    input wire [`MQR_SYM_W-1:0] sym,
    input wire ctx_low,
    input wire [3:0] last_ordinal,
    input wire [`MQR_MAX_PORTS-1:0] active,
    input wire [2:0] vshift,
    input wire [2:0] vshift3,

    output wire [1:0] two_taps,
    output wire [2*B_W-1:0] b0,
    output wire [2*B_W-1:0] b1,
    output reg [`MQR_MAX_PORTS*2-1:0] used,
    output reg [`MQR_MAX_PORTS*2*`MQR_EST_SLOT_W-1:0] slot,
    output reg [`MQR_MAX_PORTS*2*3-1:0] k0
);

  localparam integer NP = `MQR_MAX_PORTS;
  localparam integer SLOT_W = `MQR_EST_SLOT_W;

  wire [3:0] ordinal0;
  wire [3:0] ordinal1;

  genvar gg;
  generate
    for (gg = 0; gg < 2; gg = gg + 1) begin : g_group
      mqr_ip_tap_rom u_tap_rom (
          .cp_ext      (cp_ext),
          .group       (gg == 1),
          .last_ordinal(last_ordinal[gg*2+:2]),
          .sym         (sym),
          .ordinal0    (ordinal0[gg*2+:2]),
          .ordinal1    (ordinal1[gg*2+:2]),
          .two_taps    (two_taps[gg]),
          .b0          (b0[gg*B_W+:B_W]),
          .b1          (b1[gg*B_W+:B_W])
      );
    end
  endgenerate

  // group 1 slots alternate by context; the shift of a tap follows the
  // parity of its ordinal
  integer p;
  integer t;
  reg group;
  reg [1:0] ordinal;

  always @(*) begin
    for (p = 0; p < NP; p = p + 1) begin
      for (t = 0; t < 2; t = t + 1) begin
        group = p[1];
        ordinal = (t == 0) ? ordinal0[group*2+:2] : ordinal1[group*2+:2];
        used[p*2+t] = active[p] && ((t == 0) || two_taps[group]);
        slot[(p*2+t)*SLOT_W+:SLOT_W] = group ? {ctx_low, ordinal[0]} : ordinal;
        k0[(p*2+t)*3+:3] = (ordinal[0] ^ p[0]) ? vshift3 : vshift;
      end
    end
  end

endmodule
