`include "mqr_defs.vh"

module mqr_pss_accum #(
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                       corr_valid,
    input wire [    `MQR_ROOT_W-1:0] corr_root,
    input wire [    `MQR_FHYP_W-1:0] corr_fhyp,
    input wire [NUM_ANTENNAS*18-1:0] corr_i,
    input wire [NUM_ANTENNAS*18-1:0] corr_q,
    input wire                       tag_acc_en,
    input wire                       tag_first,
    input wire                       tag_final,
    input wire                       tag_pass_end,
    input wire [               14:0] tag_addr,
    input wire [               17:0] tag_time,

    output wire                     val_valid,
    output wire [`MQR_METRIC_W-1:0] val_metric,
    output wire [  `MQR_ROOT_W-1:0] val_root,
    output wire [  `MQR_FHYP_W-1:0] val_fhyp,
    output wire [             17:0] val_time,
    output wire                     pass_end
);

  localparam integer CORR_W = 18;
  localparam integer SQ_W = 2 * CORR_W - 1;
  localparam integer POW_W = 21;
  localparam integer POW_SHIFT = 14;
  localparam integer SUM_W = 23;
  localparam integer TAG_W = 4 + 15 + 18;
  localparam integer CTL_W = 1 + `MQR_ROOT_W + `MQR_FHYP_W + TAG_W;
  localparam integer WORD_W = `MQR_FHYP_W + `MQR_METRIC_W;
  localparam integer DEPTH = 28800;
  localparam [`MQR_METRIC_W-1:0] METRIC_MAX = {`MQR_METRIC_W{1'b1}};
  localparam [`MQR_FHYP_W-1:0] FHYP_LAST = 2'd2;

  wire [TAG_W-1:0] tag_in = {tag_acc_en, tag_first, tag_final, tag_pass_end, tag_addr, tag_time};
  wire [CTL_W-1:0] ctl_in = {corr_valid, corr_root, corr_fhyp, tag_in};

  reg  [CTL_W-1:0] ctl1_reg;
  reg  [CTL_W-1:0] ctl2_reg;
  reg  [CTL_W-1:0] ctl3_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ctl1_reg <= {CTL_W{1'b0}};
      ctl2_reg <= {CTL_W{1'b0}};
      ctl3_reg <= {CTL_W{1'b0}};
    end else begin
      ctl1_reg <= ctl_in;
      ctl2_reg <= ctl1_reg;
      ctl3_reg <= ctl2_reg;
    end
  end

  // power per antenna
  wire [NUM_ANTENNAS*POW_W-1:0] power_flat;

  genvar a;
  generate
    for (a = 0; a < NUM_ANTENNAS; a = a + 1) begin : g_ant
      wire signed [CORR_W-1:0] ci = corr_i[a*CORR_W+:CORR_W];
      wire signed [CORR_W-1:0] cq = corr_q[a*CORR_W+:CORR_W];
      reg [SQ_W-1:0] sq_i_reg;
      reg [SQ_W-1:0] sq_q_reg;
      reg [POW_W-1:0] power_reg;
      // the sum never reaches its top bit, and the low bits fall away with the shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SQ_W:0] sq_sum = {1'b0, sq_i_reg} + {1'b0, sq_q_reg};
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        sq_i_reg  <= ci * ci;
        sq_q_reg  <= cq * cq;
        power_reg <= sq_sum[POW_SHIFT+:POW_W];
      end

      assign power_flat[a*POW_W+:POW_W] = power_reg;
    end
  endgenerate

  // antenna sum, two adder levels for up to four antennas
  wire [SUM_W-1:0] power_pad[0:3];

  genvar slot;
  generate
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_pad
      if (slot < NUM_ANTENNAS) begin : g_used
        assign power_pad[slot] = {{(SUM_W - POW_W) {1'b0}}, power_flat[slot*POW_W+:POW_W]};
      end else begin : g_unused
        assign power_pad[slot] = {SUM_W{1'b0}};
      end
    end
  endgenerate

  reg [SUM_W-1:0] ant_sum_reg;

  always @(posedge clk) begin
    ant_sum_reg <= (power_pad[0] + power_pad[1]) + (power_pad[2] + power_pad[3]);
  end

  // frequency maximum
  wire                   c3_valid = ctl3_reg[CTL_W-1];
  wire [`MQR_ROOT_W-1:0] c3_root = ctl3_reg[TAG_W+`MQR_FHYP_W+:`MQR_ROOT_W];
  wire [`MQR_FHYP_W-1:0] c3_fhyp = ctl3_reg[TAG_W+:`MQR_FHYP_W];
  wire [      TAG_W-1:0] c3_tag = ctl3_reg[TAG_W-1:0];

  reg  [      SUM_W-1:0] fmax_reg;
  reg  [`MQR_FHYP_W-1:0] fidx_reg;
  wire                   take = (c3_fhyp == 2'd0) || (ant_sum_reg > fmax_reg);
  wire [      SUM_W-1:0] fmax_next = take ? ant_sum_reg : fmax_reg;
  wire [`MQR_FHYP_W-1:0] fidx_next = take ? c3_fhyp : fidx_reg;

  reg                    r0_valid_reg;
  reg  [      SUM_W-1:0] r0_value_reg;
  reg  [`MQR_FHYP_W-1:0] r0_fhyp_reg;
  reg  [`MQR_ROOT_W-1:0] r0_root_reg;
  reg  [      TAG_W-1:0] r0_tag_reg;

  always @(posedge clk) begin
    if (c3_valid) begin
      fmax_reg <= fmax_next;
      fidx_reg <= fidx_next;
    end
    r0_value_reg <= fmax_next;
    r0_fhyp_reg  <= fidx_next;
    r0_root_reg  <= c3_root;
    r0_tag_reg   <= c3_tag;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      r0_valid_reg <= 1'b0;
    end else begin
      r0_valid_reg <= c3_valid && (c3_fhyp == FHYP_LAST);
    end
  end

  // half-frame memory read
  wire                   r0_acc_en = r0_tag_reg[TAG_W-1];
  wire                   r0_first = r0_tag_reg[TAG_W-2];
  wire [           14:0] r0_addr = r0_tag_reg[18+:15] + {13'd0, r0_root_reg};
  wire                   read_en = r0_valid_reg && r0_acc_en && !r0_first;

  reg                    r1_valid_reg;
  reg  [      SUM_W-1:0] r1_value_reg;
  reg  [`MQR_FHYP_W-1:0] r1_fhyp_reg;
  reg  [`MQR_ROOT_W-1:0] r1_root_reg;
  reg  [      TAG_W-1:0] r1_tag_reg;
  reg  [           14:0] r1_addr_reg;

  always @(posedge clk) begin
    r1_value_reg <= r0_value_reg;
    r1_fhyp_reg  <= r0_fhyp_reg;
    r1_root_reg  <= r0_root_reg;
    r1_tag_reg   <= r0_tag_reg;
    r1_addr_reg  <= r0_addr;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= r0_valid_reg;
    end
  end

  // combine
  // the stored hypothesis is overwritten, never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire r1_first = r1_tag_reg[TAG_W-2];
  wire [`MQR_METRIC_W:0] sum_full = {1'b0, ram_rdata[`MQR_METRIC_W-1:0]} + {2'b0, r1_value_reg};
  wire [`MQR_METRIC_W-1:0]   sum_sat = sum_full[`MQR_METRIC_W] ? METRIC_MAX : sum_full[`MQR_METRIC_W-1:0];

  reg w_valid_reg;
  reg [`MQR_METRIC_W-1:0] w_metric_reg;
  reg [`MQR_FHYP_W-1:0] w_fhyp_reg;
  reg [`MQR_ROOT_W-1:0] w_root_reg;
  reg [TAG_W-1:0] w_tag_reg;
  reg [14:0] w_addr_reg;

  always @(posedge clk) begin
    w_metric_reg <= r1_first ? {1'b0, r1_value_reg} : sum_sat;
    w_fhyp_reg   <= r1_fhyp_reg;
    w_root_reg   <= r1_root_reg;
    w_tag_reg    <= r1_tag_reg;
    w_addr_reg   <= r1_addr_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      w_valid_reg <= 1'b0;
    end else begin
      w_valid_reg <= r1_valid_reg;
    end
  end

  // write back
  wire w_acc_en = w_tag_reg[TAG_W-1];
  wire w_final = w_tag_reg[TAG_W-3];
  wire w_pass_end = w_tag_reg[TAG_W-4];
  wire write_en = w_valid_reg && w_acc_en;

  mqr_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_halfframe_ram (
      .clk  (clk),
      .en   (read_en || write_en),
      .we   (write_en),
      .addr (write_en ? w_addr_reg : r0_addr),
      .wdata({w_fhyp_reg, w_metric_reg}),
      .rdata(ram_rdata)
  );

  assign val_valid  = write_en && w_final;
  assign val_metric = w_metric_reg;
  assign val_root   = w_root_reg;
  assign val_fhyp   = w_fhyp_reg;
  assign val_time   = w_tag_reg[17:0];
  assign pass_end   = w_valid_reg && w_pass_end && (w_root_reg == 2'd0);

endmodule
