`include "mqr_defs.vh"

module mqr_sss_group_test (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input  wire                   start,
    input  wire [`MQR_ROOT_W-1:0] nid2,
    output wire                   done,

    output wire         g_rd_en,
    output wire [  4:0] g_rd_addr,
    input  wire [199:0] g_rd_data,

    output wire                     q_valid,
    output wire [              9:0] q_index,
    output wire [`MQR_METRIC_W-1:0] q_metric
);

  `include "mqr_sss_mseq.vh"

  localparam integer G_W = 25;
  localparam integer PAIR_W = G_W + 1;
  localparam integer Z_W = 31;
  localparam integer ZS_W = 24;
  localparam integer Z_SHIFT = 6;
  localparam integer SQ_W = 2 * ZS_W;
  localparam integer Q_SHIFT = 14;
  localparam [7:0] GROUP_LAST = 8'd167;
  localparam [4:0] SLOT_LAST = 5'd31;
  localparam signed [Z_W-Z_SHIFT-1:0] ZS_MAX = 8388607;
  localparam signed [Z_W-Z_SHIFT-1:0] ZS_MIN = -8388607;
  localparam [`MQR_METRIC_W-1:0] METRIC_MAX = {`MQR_METRIC_W{1'b1}};

  // group loop: slot 0 fetches m0 and m1, slots 1 to 31 read the pairs
  reg        active_reg;
  reg  [7:0] group_reg;
  reg  [4:0] slot_reg;
  wire [9:0] group_m;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      active_reg <= 1'b0;
      group_reg  <= 8'd0;
      slot_reg   <= 5'd0;
    end else if (start) begin
      active_reg <= 1'b1;
      group_reg  <= 8'd0;
      slot_reg   <= 5'd0;
    end else if (active_reg) begin
      slot_reg <= slot_reg + 5'd1;
      if (slot_reg == SLOT_LAST) begin
        group_reg <= group_reg + 8'd1;
        if (group_reg == GROUP_LAST) begin
          active_reg <= 1'b0;
        end
      end
    end
  end

  mqr_sss_group_rom u_group_rom (
      .clk (clk),
      .en  (active_reg && (slot_reg == 5'd0)),
      .addr(group_reg),
      .data(group_m)
  );

  // sequence indexes, all modulo 31
  function [4:0] wrap31;
    input [5:0] value;
    wrap31 = (value >= 6'd31) ? value[4:0] - 5'd31 : value[4:0];
  endfunction

  wire [4:0] m0 = group_m[4:0];
  wire [4:0] m1 = group_m[9:5];
  wire       first_slot = (slot_reg == 5'd1);
  reg  [4:0] s0_index_reg;
  reg  [4:0] s1_index_reg;
  reg  [4:0] c0_index_reg;
  reg  [4:0] c1_index_reg;
  reg  [4:0] z0_index_reg;
  reg  [4:0] z1_index_reg;
  wire [4:0] s0_index = first_slot ? m0 : s0_index_reg;
  wire [4:0] s1_index = first_slot ? m1 : s1_index_reg;
  wire [4:0] c0_index = first_slot ? {3'd0, nid2} : c0_index_reg;
  wire [4:0] c1_index = first_slot ? {3'd0, nid2} + 5'd3 : c1_index_reg;
  wire [4:0] z0_index = first_slot ? {2'd0, m0[2:0]} : z0_index_reg;
  wire [4:0] z1_index = first_slot ? {2'd0, m1[2:0]} : z1_index_reg;
  wire       reading = active_reg && (slot_reg != 5'd0);

  always @(posedge clk) begin
    if (reading) begin
      s0_index_reg <= wrap31({1'b0, s0_index} + 6'd1);
      s1_index_reg <= wrap31({1'b0, s1_index} + 6'd1);
      c0_index_reg <= wrap31({1'b0, c0_index} + 6'd1);
      c1_index_reg <= wrap31({1'b0, c1_index} + 6'd1);
      z0_index_reg <= wrap31({1'b0, z0_index} + 6'd1);
      z1_index_reg <= wrap31({1'b0, z1_index} + 6'd1);
    end
  end

  assign g_rd_en   = reading;
  assign g_rd_addr = slot_reg - 5'd1;

  // sign bits, one means minus
  // the indexes stay below 31; the tables are padded to 32 bits so that a
  // 5-bit index always reads a defined bit
  localparam [31:0] SIGN_S = {1'b0, SEQ_S};
  localparam [31:0] SIGN_C = {1'b0, SEQ_C};
  localparam [31:0] SIGN_Z = {1'b0, SEQ_Z};
  wire       s0 = SIGN_S[s0_index];
  wire       s1 = SIGN_S[s1_index];
  wire       c0 = SIGN_C[c0_index];
  wire       c1 = SIGN_C[c1_index];
  wire       z0 = SIGN_Z[z0_index];
  wire       z1 = SIGN_Z[z1_index];

  reg        p_valid_reg;
  reg        p_last_reg;
  reg        p_first_reg;
  reg  [7:0] p_group_reg;
  reg  [3:0] p_sign_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      p_valid_reg <= 1'b0;
    end else begin
      p_valid_reg <= reading;
    end
    if (reading) begin
      p_first_reg <= first_slot;
      p_last_reg  <= (slot_reg == SLOT_LAST);
      p_group_reg <= group_reg;
      p_sign_reg  <= {s0 ^ c1 ^ z1, s1 ^ c0, s1 ^ c1 ^ z0, s0 ^ c0};
    end
  end

  // signed pair sums per half-frame position and cp type
  function signed [PAIR_W-1:0] pair;
    input [2*G_W-1:0] even;
    input [2*G_W-1:0] odd;
    input even_minus;
    input odd_minus;
    input part;
    reg signed [PAIR_W-1:0] e;
    reg signed [PAIR_W-1:0] o;
    begin
      e = part ? {even[2*G_W-1], even[2*G_W-1:G_W]} : {even[G_W-1], even[G_W-1:0]};
      o = part ? {odd[2*G_W-1], odd[2*G_W-1:G_W]} : {odd[G_W-1], odd[G_W-1:0]};
      pair = (even_minus ? -e : e) + (odd_minus ? -o : o);
    end
  endfunction

  reg                     a_valid_reg;
  reg                     a_first_reg;
  reg                     a_last_reg;
  reg        [       7:0] a_group_reg;
  reg signed [PAIR_W-1:0] pair_reg    [0:7];

  integer                 hc;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= p_valid_reg;
    end
    if (p_valid_reg) begin
      a_first_reg <= p_first_reg;
      a_last_reg  <= p_last_reg;
      a_group_reg <= p_group_reg;
    end
    for (hc = 0; hc < 4; hc = hc + 1) begin
      pair_reg[2*hc] <= pair(
          g_rd_data[(hc%2)*100+:50],
          g_rd_data[(hc%2)*100+50+:50],
          p_sign_reg[2*(hc/2)],
          p_sign_reg[2*(hc/2)+1],
          1'b0
      );
      pair_reg[2*hc+1] <= pair(
          g_rd_data[(hc%2)*100+:50],
          g_rd_data[(hc%2)*100+50+:50],
          p_sign_reg[2*(hc/2)],
          p_sign_reg[2*(hc/2)+1],
          1'b1
      );
    end
  end

  // test sums, index hc = 2h + c
  reg signed [Z_W-1:0] z_reg          [0:7];
  reg signed [Z_W-1:0] z_hold_reg     [0:7];
  reg        [    7:0] hold_group_reg;
  reg                  hold_valid_reg;

  integer              zi;
  always @(posedge clk) begin
    if (a_valid_reg) begin
      for (zi = 0; zi < 8; zi = zi + 1) begin
        z_reg[zi] <= a_first_reg ? {{(Z_W - PAIR_W) {pair_reg[zi][PAIR_W-1]}}, pair_reg[zi]} :
            z_reg[zi] + {{(Z_W - PAIR_W) {pair_reg[zi][PAIR_W-1]}}, pair_reg[zi]};
      end
    end
  end

  // metrics leave one per four cycles so that the combiner can read and write its memory
  reg [3:0] out_slot_reg;
  reg       z_done_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      z_done_reg <= 1'b0;
    end else begin
      z_done_reg <= a_valid_reg && a_last_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      hold_valid_reg <= 1'b0;
      out_slot_reg   <= 4'd0;
    end else if (z_done_reg) begin
      hold_valid_reg <= 1'b1;
      out_slot_reg   <= 4'd0;
    end else if (hold_valid_reg) begin
      out_slot_reg <= out_slot_reg + 4'd1;
      if (out_slot_reg == 4'd15) begin
        hold_valid_reg <= 1'b0;
      end
    end
  end

  integer zh;
  always @(posedge clk) begin
    if (z_done_reg) begin
      hold_group_reg <= a_group_reg;
      for (zh = 0; zh < 8; zh = zh + 1) begin
        z_hold_reg[zh] <= z_reg[zh];
      end
    end
  end

  // squared magnitude
  wire        [            1:0] out_hc = out_slot_reg[3:2];
  wire                          out_fire = hold_valid_reg && (out_slot_reg[1:0] == 2'd0);
  // the shift drops the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [        Z_W-1:0] z_i = z_hold_reg[{out_hc, 1'b0}];
  wire        [        Z_W-1:0] z_q = z_hold_reg[{out_hc, 1'b1}];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [Z_W-Z_SHIFT-1:0] zs_i_full = z_i[Z_W-1:Z_SHIFT];
  wire signed [Z_W-Z_SHIFT-1:0] zs_q_full = z_q[Z_W-1:Z_SHIFT];

  function signed [ZS_W-1:0] clamp_zs;
    input signed [Z_W-Z_SHIFT-1:0] value;
    begin
      if (value > ZS_MAX) begin
        clamp_zs = ZS_MAX[ZS_W-1:0];
      end else if (value < ZS_MIN) begin
        clamp_zs = ZS_MIN[ZS_W-1:0];
      end else begin
        clamp_zs = value[ZS_W-1:0];
      end
    end
  endfunction

  reg                            sq_valid_reg;
  reg        [              9:0] sq_index_reg;
  reg signed [         ZS_W-1:0] zs_i_reg;
  reg signed [         ZS_W-1:0] zs_q_reg;
  reg        [         SQ_W-1:0] sq_i_reg;
  reg        [         SQ_W-1:0] sq_q_reg;
  reg                            m_valid_reg;
  reg        [              9:0] m_index_reg;
  reg                            r_valid_reg;
  reg        [              9:0] r_index_reg;
  reg        [`MQR_METRIC_W-1:0] r_metric_reg;

  // the low bits fall away with the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [           SQ_W:0] sq_sum = {1'b0, sq_i_reg} + {1'b0, sq_q_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire       [   SQ_W-Q_SHIFT:0] q_full = sq_sum[SQ_W:Q_SHIFT];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      sq_valid_reg <= 1'b0;
      m_valid_reg  <= 1'b0;
      r_valid_reg  <= 1'b0;
    end else begin
      sq_valid_reg <= out_fire;
      m_valid_reg  <= sq_valid_reg;
      r_valid_reg  <= m_valid_reg;
    end
    sq_index_reg <= {hold_group_reg, out_hc};
    zs_i_reg <= clamp_zs(zs_i_full);
    zs_q_reg <= clamp_zs(zs_q_full);
    m_index_reg <= sq_index_reg;
    sq_i_reg <= zs_i_reg * zs_i_reg;
    sq_q_reg <= zs_q_reg * zs_q_reg;
    r_index_reg <= m_index_reg;
    r_metric_reg <= (q_full > {{(SQ_W - Q_SHIFT + 1 - `MQR_METRIC_W) {1'b0}}, METRIC_MAX}) ?
        METRIC_MAX : q_full[`MQR_METRIC_W-1:0];
  end

  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= r_valid_reg && (r_index_reg == {8'd167, 2'd3});
    end
  end

  assign q_valid = r_valid_reg;
  assign q_index = r_index_reg;
  assign q_metric = r_metric_reg;
  assign done = done_reg;

endmodule
