`include "mqr_defs.vh"
`include "mqr_eq_defs.vh"

module mqr_eq_solve_vr (
    input wire clk,
    input wire [2*`MQR_GRAM_W+`MQR_EQ_RECIP_W+`MQR_SIGMA_MANT_W+6+`MQR_SOLVE_SHIFT_W:0] in_pick,
    output wire [2*`MQR_SOLVE_V_W-1:0] out_v,
    output wire [`MQR_SOLVE_Q_FRAC:0] out_r
);

  `include "mqr_eq_solve_sched.vh"

  localparam integer GW = `MQR_GRAM_W;
  localparam integer RW = `MQR_EQ_RECIP_W;
  localparam integer VW = `MQR_SOLVE_V_W;
  localparam integer QF = `MQR_SOLVE_Q_FRAC;
  localparam integer SW = `MQR_SOLVE_SHIFT_W;
  localparam integer MW = `MQR_SIGMA_MANT_W;
  localparam integer UR_W = GW + RW + 1;
  localparam integer P_W = MW + RW;
  localparam signed [SW-1:0] SHIFT_P = P_W[SW-1:0];
  localparam signed [SW-1:0] SHIFT_ZERO = 0;
  localparam integer NEG_QF = -QF;
  localparam signed [SW-1:0] SHIFT_NEG_QF = NEG_QF[SW-1:0];
  localparam [QF:0] R_ONE = 1 << QF;
  localparam [P_W:0] R_ONE_P = 1 << QF;
  localparam [P_W+QF:0] R_ONE_WIDE = 1 << QF;

  // v in two steps: the shift by h - 1 (h is at least 17), then the
  // rounding and the saturation
  function automatic [UR_W-1:0] shift_v;
    input signed [UR_W-1:0] product;
    input [5:0] h;
    begin
      shift_v = product >>> (h - 6'd1);
    end
  endfunction

  function automatic [VW-1:0] round_v;
    input signed [UR_W-1:0] shifted;
    reg signed [UR_W:0] halved;
    begin
      halved = ($signed({shifted[UR_W-1], shifted}) + 1) >>> 1;
      if (halved > $signed({{(UR_W - VW + 2) {1'b0}}, {(VW - 1) {1'b1}}})) begin
        round_v = {1'b0, {(VW - 1) {1'b1}}};
      end else if (halved < $signed({{(UR_W - VW + 2) {1'b1}}, {(VW - 1) {1'b0}}})) begin
        round_v = {1'b1, {(VW - 1) {1'b0}}};
      end else begin
        round_v = halved[VW-1:0];
      end
    end
  endfunction

  // r in two steps: the shift with its rounding bit kept, then the
  // rounding and the clamp to one
  localparam integer R_RIGHT = 0;
  localparam integer R_LEFT = 1;
  localparam integer R_ZERO = 2;
  localparam integer R_FULL = 3;

  function automatic [P_W+QF+2:0] shift_r;
    input [P_W-1:0] p;
    input signed [SW-1:0] t;
    reg [P_W+QF:0] value;
    reg [1:0] mode;
    begin
      value = {(P_W + QF + 1) {1'b0}};
      if (t > SHIFT_P) begin
        mode = R_ZERO[1:0];
      end else if (t > SHIFT_ZERO) begin
        mode  = R_RIGHT[1:0];
        value = {{(QF + 1) {1'b0}}, p} >> (t - 1);
      end else if (p == {P_W{1'b0}}) begin
        mode = R_ZERO[1:0];
      end else if (t < SHIFT_NEG_QF) begin
        mode = R_FULL[1:0];
      end else begin
        mode  = R_LEFT[1:0];
        value = {{(QF + 1) {1'b0}}, p} << (-t);
      end
      shift_r = {mode, value};
    end
  endfunction

  function automatic [QF:0] scale_r;
    input [P_W+QF+2:0] shifted;
    reg [1:0] mode;
    reg [P_W+QF:0] value;
    reg [P_W:0] rounded;
    begin
      mode  = shifted[P_W+QF+2:P_W+QF+1];
      value = shifted[P_W+QF:0];
      if (mode == R_ZERO[1:0]) begin
        scale_r = {(QF + 1) {1'b0}};
      end else if (mode == R_FULL[1:0]) begin
        scale_r = R_ONE;
      end else if (mode == R_RIGHT[1:0]) begin
        rounded = (value[P_W:0] + {{P_W{1'b0}}, 1'b1}) >> 1;
        scale_r = (rounded > R_ONE_P) ? R_ONE : rounded[QF:0];
      end else begin
        scale_r = (value > R_ONE_WIDE) ? R_ONE : value[QF:0];
      end
    end
  endfunction

  // one layer per cycle: u I, u Q and nm, each times the layer's reciprocal
  reg [GW-1:0] v_u_i_reg;
  reg [GW-1:0] v_u_q_reg;
  reg [RW-1:0] v_recip_reg;
  reg [MW-1:0] v_mant_reg;
  reg [5:0] v_h_reg;
  reg [SW-1:0] v_t_reg;
  reg v_active_reg;

  always @(posedge clk) begin
    {v_active_reg, v_t_reg, v_h_reg, v_mant_reg, v_recip_reg, v_u_q_reg, v_u_i_reg} <= in_pick;
  end

  wire signed [UR_W-1:0] ur_i;
  wire signed [UR_W-1:0] ur_q;
  wire signed [UR_W-1:0] nr;

  mqr_eq_solve_mul #(
      .A_W(GW),
      .B_W(RW + 1)
  ) u_ur_i (
      .clk(clk),
      .a  (v_u_i_reg),
      .b  ({1'b0, v_recip_reg}),
      .p  (ur_i)
  );

  mqr_eq_solve_mul #(
      .A_W(GW),
      .B_W(RW + 1)
  ) u_ur_q (
      .clk(clk),
      .a  (v_u_q_reg),
      .b  ({1'b0, v_recip_reg}),
      .p  (ur_q)
  );

  mqr_eq_solve_mul #(
      .A_W(GW),
      .B_W(RW + 1)
  ) u_nr (
      .clk(clk),
      .a  ({{(GW - MW) {1'b0}}, v_mant_reg}),
      .b  ({1'b0, v_recip_reg}),
      .p  (nr)
  );

  wire [5:0] h_at_prod;
  wire [SW-1:0] t_at_prod;
  wire active_at_prod;

  mqr_eq_solve_delay #(
      .W    (6 + SW + 1),
      .DEPTH(SCHED_MUL_LAT)
  ) u_v_side (
      .clk(clk),
      .in ({v_active_reg, v_t_reg, v_h_reg}),
      .out({active_at_prod, t_at_prod, h_at_prod})
  );

  reg [2*UR_W-1:0] v_shift_reg;
  reg v_active_shift_reg;
  reg [P_W+QF+2:0] r_shift_reg;
  reg [2*VW-1:0] v_reg;
  reg [QF:0] r_reg;

  always @(posedge clk) begin
    v_shift_reg <= {shift_v(ur_q, h_at_prod), shift_v(ur_i, h_at_prod)};
    v_active_shift_reg <= active_at_prod;
    r_shift_reg <= shift_r(nr[P_W-1:0], t_at_prod);
    if (v_active_shift_reg) begin
      v_reg <= {round_v(v_shift_reg[UR_W+:UR_W]), round_v(v_shift_reg[0+:UR_W])};
    end else begin
      v_reg <= {(2 * VW) {1'b0}};
    end
    r_reg <= scale_r(r_shift_reg);
  end

  assign out_v = v_reg;
  assign out_r = r_reg;

endmodule
