`include "mqr_defs.vh"

module mqr_rb_re_count #(
    parameter integer IDX_W   = 3,
    parameter integer RBMAP_W = 128
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire start,
    input wire [IDX_W-1:0] start_idx,
    input wire [6:0] nrb,
    input wire [RBMAP_W-1:0] rbmap,
    input wire [`MQR_SYM_W-1:0] sym,
    input wire [`MQR_SF_W-1:0] sf,
    input wire cp_ext,
    input wire tdd,
    input wire [`MQR_PORTS_W-1:0] ports,
    input wire [2:0] vshift,
    input wire [`MQR_SYM_W-1:0] first_data_sym,

    output wire done,
    output wire [IDX_W-1:0] done_idx,
    output wire [`MQR_RE_LEFT_W-1:0] done_count
);

  localparam integer LEFT_W = `MQR_RE_LEFT_W;

  reg busy_reg;
  reg [IDX_W-1:0] idx_reg;
  reg [6:0] rb_reg;
  reg [6:0] nrb_reg;
  reg [RBMAP_W-1:0] rbmap_reg;
  reg [`MQR_SYM_W-1:0] sym_reg;
  reg [`MQR_SF_W-1:0] sf_reg;
  reg cp_ext_reg;
  reg [`MQR_PORTS_W-1:0] ports_reg;
  reg [`MQR_SYM_W-1:0] first_reg;
  reg mask_valid_reg;
  reg mask_last_reg;
  reg [11:0] mask_reg;
  reg [LEFT_W-1:0] acc_reg;
  wire [11:0] mask;

  mqr_rb_re_class u_class (
      .rb            (rb_reg),
      .allocated     (rbmap_reg[rb_reg]),
      .sym           (sym_reg),
      .sf            (sf_reg),
      .cp_ext        (cp_ext_reg),
      .tdd           (tdd),
      .ports         (ports_reg),
      .vshift        (vshift),
      .nrb           (nrb_reg),
      .first_data_sym(first_reg),
      .data_mask     (mask)
  );

  // data res of one rb
  reg [3:0] pop;
  integer bit_index;
  always @(*) begin
    pop = 4'd0;
    for (bit_index = 0; bit_index < 12; bit_index = bit_index + 1) begin
      pop = pop + {3'd0, mask_reg[bit_index]};
    end
  end

  wire [LEFT_W-1:0] acc_next = acc_reg + {{(LEFT_W - 4) {1'b0}}, pop};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      busy_reg       <= 1'b0;
      mask_valid_reg <= 1'b0;
      mask_last_reg  <= 1'b0;
      acc_reg        <= {LEFT_W{1'b0}};
      rb_reg         <= 7'd0;
      idx_reg        <= {IDX_W{1'b0}};
    end else begin
      mask_valid_reg <= busy_reg;
      mask_last_reg  <= busy_reg && (rb_reg == nrb_reg - 7'd1);
      if (mask_valid_reg) begin
        acc_reg <= acc_next;
      end
      if (start) begin
        busy_reg <= 1'b1;
        idx_reg  <= start_idx;
        rb_reg   <= 7'd0;
        acc_reg  <= {LEFT_W{1'b0}};
      end else if (busy_reg) begin
        rb_reg <= rb_reg + 7'd1;
        if (rb_reg == nrb_reg - 7'd1) begin
          busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    mask_reg <= mask;
    if (start) begin
      nrb_reg    <= nrb;
      rbmap_reg  <= rbmap;
      sym_reg    <= sym;
      sf_reg     <= sf;
      cp_ext_reg <= cp_ext;
      ports_reg  <= ports;
      first_reg  <= first_data_sym;
    end
  end

  assign done       = mask_valid_reg && mask_last_reg;
  assign done_idx   = idx_reg;
  assign done_count = acc_next;

endmodule
