module mqr_eq_pair #(
    parameter integer ACC_W  = 40,
    parameter integer SIDE_W = 8,
    parameter integer NUM_W  = 42
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire beat_valid,
    input wire beat_pair,
    input wire beat_second,
    input wire [2*ACC_W-1:0] beat_c1,
    input wire [2*ACC_W-1:0] beat_c2,
    input wire [ACC_W-1:0] beat_g,
    input wire signed [6:0] beat_xe,
    input wire signed [6:0] beat_ge,
    input wire [SIDE_W-1:0] beat_side,

    output wire item_valid,
    output wire [2*NUM_W-1:0] item_n,
    output wire signed [7:0] item_xn,
    output wire [NUM_W-2:0] item_d,
    output wire signed [7:0] item_ed,
    output wire [SIDE_W-1:0] item_side
);

  // beat sums as held between the steps
  localparam integer BEAT_W = 5 * ACC_W + 14;

  wire [BEAT_W-1:0] beat_sums = {beat_xe, beat_ge, beat_g, beat_c2, beat_c1};

  reg pending_reg;
  reg [BEAT_W-1:0] pending_sums_reg;
  reg [SIDE_W-1:0] pending_side_reg;

  // a lone first beat ahead of a non-pair beat runs as two steps
  reg deferred_reg;
  reg [BEAT_W-1:0] deferred_sums_reg;
  reg [SIDE_W-1:0] deferred_side_reg;

  // step request
  reg step_valid;
  reg step_mrc;
  reg step_has0;
  reg step_has1;
  reg [BEAT_W-1:0] step_sums0;
  reg [BEAT_W-1:0] step_sums1;
  reg [SIDE_W-1:0] step_side0;
  reg [SIDE_W-1:0] step_side1;
  reg pending_next;
  reg [BEAT_W-1:0] pending_sums_next;
  reg [SIDE_W-1:0] pending_side_next;
  reg deferred_next;

  always @(*) begin
    step_valid = 1'b0;
    step_mrc = 1'b0;
    step_has0 = 1'b0;
    step_has1 = 1'b0;
    step_sums0 = beat_sums;
    step_sums1 = beat_sums;
    step_side0 = beat_side;
    step_side1 = beat_side;
    pending_next = pending_reg;
    pending_sums_next = pending_sums_reg;
    pending_side_next = pending_side_reg;
    deferred_next = 1'b0;

    if (deferred_reg) begin
      step_valid = 1'b1;
      step_mrc   = 1'b1;
      step_has0  = 1'b1;
      step_sums0 = deferred_sums_reg;
      step_side0 = deferred_side_reg;
    end else if (beat_valid) begin
      if (beat_pair && beat_second) begin
        step_valid = 1'b1;
        step_has0 = pending_reg;
        step_has1 = 1'b1;
        step_sums0 = pending_sums_reg;
        step_side0 = pending_side_reg;
        pending_next = 1'b0;
      end else if (pending_reg) begin
        step_valid = 1'b1;
        step_has0  = 1'b1;
        step_sums0 = pending_sums_reg;
        step_side0 = pending_side_reg;
        if (beat_pair) begin
          pending_sums_next = beat_sums;
          pending_side_next = beat_side;
        end else begin
          pending_next  = 1'b0;
          deferred_next = 1'b1;
        end
      end else if (beat_pair) begin
        pending_next = 1'b1;
        pending_sums_next = beat_sums;
        pending_side_next = beat_side;
      end else begin
        step_valid = 1'b1;
        step_mrc   = 1'b1;
        step_has0  = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      pending_reg  <= 1'b0;
      deferred_reg <= 1'b0;
    end else begin
      pending_reg  <= pending_next;
      deferred_reg <= deferred_next;
    end
  end

  always @(posedge clk) begin
    pending_sums_reg <= pending_sums_next;
    pending_side_reg <= pending_side_next;
    if (beat_valid) begin
      deferred_sums_reg <= beat_sums;
      deferred_side_reg <= beat_side;
    end
  end

  // step 1: common exponents and shifts
  reg q1_valid_reg;
  reg q1_mrc_reg;
  reg q1_has0_reg;
  reg q1_has1_reg;
  reg [BEAT_W-1:0] q1_sums0_reg;
  reg [BEAT_W-1:0] q1_sums1_reg;
  reg [SIDE_W-1:0] q1_side0_reg;
  reg [SIDE_W-1:0] q1_side1_reg;
  reg signed [6:0] q1_xp_reg;
  reg signed [6:0] q1_gp_reg;
  reg [5:0] q1_xs0_reg;
  reg [5:0] q1_xs1_reg;
  reg [5:0] q1_gs0_reg;
  reg [5:0] q1_gs1_reg;

  wire signed [6:0] xe0 = step_sums0[5*ACC_W+7+:7];
  wire signed [6:0] ge0 = step_sums0[5*ACC_W+:7];
  wire signed [6:0] xe1 = step_sums1[5*ACC_W+7+:7];
  wire signed [6:0] ge1 = step_sums1[5*ACC_W+:7];
  reg signed [6:0] xp;
  reg signed [6:0] gp;

  function automatic [5:0] shift_cap;
    input signed [6:0] high;
    input signed [6:0] low;
    reg signed [7:0] diff;
    begin
      diff = high - low;
      shift_cap = (diff > 8'sd63) ? 6'd63 : diff[5:0];
    end
  endfunction

  always @(*) begin
    if (step_has0 && step_has1) begin
      xp = (xe0 > xe1) ? xe0 : xe1;
      gp = (ge0 > ge1) ? ge0 : ge1;
    end else if (step_has0) begin
      xp = xe0;
      gp = ge0;
    end else begin
      xp = xe1;
      gp = ge1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      q1_valid_reg <= 1'b0;
    end else begin
      q1_valid_reg <= step_valid;
    end
  end

  always @(posedge clk) begin
    q1_mrc_reg <= step_mrc;
    q1_has0_reg <= step_has0;
    q1_has1_reg <= step_has1;
    q1_sums0_reg <= step_sums0;
    q1_sums1_reg <= step_sums1;
    q1_side0_reg <= step_side0;
    q1_side1_reg <= step_side1;
    q1_xp_reg <= xp;
    q1_gp_reg <= gp;
    q1_xs0_reg <= shift_cap(xp, xe0);
    q1_xs1_reg <= shift_cap(xp, xe1);
    q1_gs0_reg <= shift_cap(gp, ge0);
    q1_gs1_reg <= shift_cap(gp, ge1);
  end

  // step 2: operands aligned to the pair exponents
  function automatic signed [NUM_W-1:0] align;
    input present;
    input signed [ACC_W-1:0] value;
    input [5:0] shift;
    reg signed [NUM_W-1:0] wide;
    begin
      wide = {{(NUM_W - ACC_W) {value[ACC_W-1]}}, value};
      if (present) begin
        align = wide >>> shift;
      end else begin
        align = {NUM_W{1'b0}};
      end
    end
  endfunction

  wire signed [NUM_W-1:0] c1_0_i = align(q1_has0_reg, q1_sums0_reg[0+:ACC_W], q1_xs0_reg);
  wire signed [NUM_W-1:0] c1_0_q = align(q1_has0_reg, q1_sums0_reg[ACC_W+:ACC_W], q1_xs0_reg);
  wire signed [NUM_W-1:0] c2_0_i = align(q1_has0_reg, q1_sums0_reg[2*ACC_W+:ACC_W], q1_xs0_reg);
  wire signed [NUM_W-1:0] c2_0_q = align(q1_has0_reg, q1_sums0_reg[3*ACC_W+:ACC_W], q1_xs0_reg);
  wire signed [NUM_W-1:0] g_0 = align(q1_has0_reg, q1_sums0_reg[4*ACC_W+:ACC_W], q1_gs0_reg);
  wire signed [NUM_W-1:0] c1_1_i = align(q1_has1_reg, q1_sums1_reg[0+:ACC_W], q1_xs1_reg);
  wire signed [NUM_W-1:0] c1_1_q = align(q1_has1_reg, q1_sums1_reg[ACC_W+:ACC_W], q1_xs1_reg);
  wire signed [NUM_W-1:0] c2_1_i = align(q1_has1_reg, q1_sums1_reg[2*ACC_W+:ACC_W], q1_xs1_reg);
  wire signed [NUM_W-1:0] c2_1_q = align(q1_has1_reg, q1_sums1_reg[3*ACC_W+:ACC_W], q1_xs1_reg);
  wire signed [NUM_W-1:0] g_1 = align(q1_has1_reg, q1_sums1_reg[4*ACC_W+:ACC_W], q1_gs1_reg);

  reg q2_valid_reg;
  reg q2_has0_reg;
  reg q2_has1_reg;
  reg q2_mrc_reg;
  reg signed [NUM_W-1:0] q2_c1_0_i_reg;
  reg signed [NUM_W-1:0] q2_c1_0_q_reg;
  reg signed [NUM_W-1:0] q2_c2_0_i_reg;
  reg signed [NUM_W-1:0] q2_c2_0_q_reg;
  reg signed [NUM_W-1:0] q2_g_0_reg;
  reg signed [NUM_W-1:0] q2_c1_1_i_reg;
  reg signed [NUM_W-1:0] q2_c1_1_q_reg;
  reg signed [NUM_W-1:0] q2_c2_1_i_reg;
  reg signed [NUM_W-1:0] q2_c2_1_q_reg;
  reg signed [NUM_W-1:0] q2_g_1_reg;
  reg signed [6:0] q2_xp_reg;
  reg signed [6:0] q2_gp_reg;
  reg [SIDE_W-1:0] q2_side0_reg;
  reg [SIDE_W-1:0] q2_side1_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      q2_valid_reg <= 1'b0;
    end else begin
      q2_valid_reg <= q1_valid_reg;
    end
  end

  always @(posedge clk) begin
    q2_has0_reg <= q1_has0_reg;
    q2_has1_reg <= q1_has1_reg;
    q2_mrc_reg <= q1_mrc_reg;
    q2_c1_0_i_reg <= c1_0_i;
    q2_c1_0_q_reg <= c1_0_q;
    q2_c2_0_i_reg <= c2_0_i;
    q2_c2_0_q_reg <= c2_0_q;
    q2_g_0_reg <= g_0;
    q2_c1_1_i_reg <= c1_1_i;
    q2_c1_1_q_reg <= c1_1_q;
    q2_c2_1_i_reg <= c2_1_i;
    q2_c2_1_q_reg <= c2_1_q;
    q2_g_1_reg <= g_1;
    q2_xp_reg <= q1_xp_reg;
    q2_gp_reg <= q1_gp_reg;
    q2_side0_reg <= q1_side0_reg;
    q2_side1_reg <= q1_side1_reg;
  end

  // step 3: pair sums
  wire signed [NUM_W-1:0] d_sum = q2_g_0_reg + q2_g_1_reg;
  wire signed [NUM_W-1:0] n0_i = q2_c1_0_i_reg + q2_c2_1_i_reg;
  wire signed [NUM_W-1:0] n0_q = q2_c1_0_q_reg + q2_c2_1_q_reg;
  wire signed [NUM_W-1:0] n1_i = q2_c1_1_i_reg - q2_c2_0_i_reg;
  wire signed [NUM_W-1:0] n1_q = q2_c1_1_q_reg - q2_c2_0_q_reg;

  reg out0_valid_reg;
  reg out1_valid_reg;
  reg [2*NUM_W-1:0] out0_n_reg;
  reg [2*NUM_W-1:0] out1_n_reg;
  reg signed [7:0] out_xn_reg;
  reg [NUM_W-2:0] out_d_reg;
  reg signed [7:0] out_ed_reg;
  reg [SIDE_W-1:0] out0_side_reg;
  reg [SIDE_W-1:0] out1_side_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      out0_valid_reg <= 1'b0;
      out1_valid_reg <= 1'b0;
    end else begin
      out0_valid_reg <= q2_valid_reg && q2_has0_reg;
      out1_valid_reg <= q2_valid_reg && q2_has1_reg;
    end
  end

  always @(posedge clk) begin
    out0_n_reg <= {n0_q, n0_i};
    out1_n_reg <= {n1_q, n1_i};
    out_xn_reg <= {q2_xp_reg[6], q2_xp_reg};
    out_d_reg <= d_sum[NUM_W-2:0];
    out_ed_reg <= q2_mrc_reg ? {q2_gp_reg[6], q2_gp_reg} : {q2_gp_reg[6], q2_gp_reg} - 8'sd1;
    out0_side_reg <= q2_side0_reg;
    out1_side_reg <= q2_side1_reg;
  end

  // the two symbols of a pair leave in consecutive cycles
  reg late_valid_reg;
  reg [2*NUM_W-1:0] late_n_reg;
  reg signed [7:0] late_xn_reg;
  reg [NUM_W-2:0] late_d_reg;
  reg signed [7:0] late_ed_reg;
  reg [SIDE_W-1:0] late_side_reg;

  wire late_now = out1_valid_reg && out0_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      late_valid_reg <= 1'b0;
    end else begin
      late_valid_reg <= late_now;
    end
  end

  always @(posedge clk) begin
    late_n_reg <= out1_n_reg;
    late_xn_reg <= out_xn_reg;
    late_d_reg <= out_d_reg;
    late_ed_reg <= out_ed_reg;
    late_side_reg <= out1_side_reg;
  end

  assign item_valid = late_valid_reg || out0_valid_reg || out1_valid_reg;
  assign item_n = late_valid_reg ? late_n_reg : out0_valid_reg ? out0_n_reg : out1_n_reg;
  assign item_xn = late_valid_reg ? late_xn_reg : out_xn_reg;
  assign item_d = late_valid_reg ? late_d_reg : out_d_reg;
  assign item_ed = late_valid_reg ? late_ed_reg : out_ed_reg;
  assign item_side = late_valid_reg ? late_side_reg : out0_valid_reg ? out0_side_reg : out1_side_reg;

endmodule
