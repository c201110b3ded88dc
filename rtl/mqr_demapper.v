`include "mqr_defs.vh"

module mqr_demapper #(
    parameter integer MAX_LAYERS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                                      cfg_input_en,
    input wire                                      cfg_epoch,
    input wire [                `MQR_LLR_SCALE_W-1:0] cfg_llr_scale,
    input wire [`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,

    input  wire                                s_eq_valid,
    output wire                                s_eq_ready,
    input  wire [MAX_LAYERS*2*`MQR_EQ_W-1:0] s_eq_sym,
    input  wire [ MAX_LAYERS*`MQR_SINR_W-1:0] s_eq_sinr,
    input  wire [              `MQR_SC_W-1:0] s_eq_sc,
    input  wire [             `MQR_TAG_W-1:0] s_eq_tag,
    input  wire                                s_eq_last,
    input  wire                                s_eq_eos,
    input  wire [         `MQR_RE_LEFT_W-1:0] s_eq_left,

    output wire                            m_dm_valid,
    input  wire                            m_dm_ready,
    output wire [                    63:0] m_dm_data,
    output wire [                     7:0] m_dm_keep,
    output wire                            m_dm_last,
    output wire [     `MQR_LLR_USER_W-1:0] m_dm_user,
    output wire                            m_dm_group_last,
    output wire                            m_dm_eos,
    output wire [         `MQR_CTX_W-1:0] m_dm_ctx,
    output wire [     `MQR_RE_LEFT_W-1:0] m_dm_left,

    output wire dm_busy
);

  localparam integer FIFO_DEPTH = 16;
  localparam integer COUNT_W = 5;
  localparam integer DELTA_W = 25;
  localparam integer PIPE_STAGES = 12;
  localparam integer META_W = 1 + 1 + 1 + `MQR_MOD_W + `MQR_LLR_USER_W + `MQR_CTX_W + `MQR_RE_LEFT_W;
  localparam integer BEAT_W = 64 + 8 + META_W - `MQR_MOD_W;

  // context lookup
  wire [ `MQR_CTX_W-1:0] in_ctx = `MQR_TAG_CTX(s_eq_tag);
  wire [`MQR_CTX_FIELD_W-1:0] in_fields = ctx_table[in_ctx*`MQR_CTX_FIELD_W+:`MQR_CTX_FIELD_W];
  wire [`MQR_SCHEME_W-1:0] in_scheme = `MQR_CTX_SCHEME(in_fields);
  wire spatial = (in_scheme == `MQR_SCHEME_CLSM) || (in_scheme == `MQR_SCHEME_OLSM);
  wire [`MQR_LAYER_W-1:0] in_last_layer = spatial ? `MQR_CTX_LAYERS(in_fields) : {`MQR_LAYER_W{1'b0}};
  wire in_stale = (`MQR_TAG_EPOCH(s_eq_tag) != cfg_epoch) || !cfg_input_en;

  // held re
  reg                               hold_valid_reg;
  reg [MAX_LAYERS*2*`MQR_EQ_W-1:0] hold_sym_reg;
  reg [ MAX_LAYERS*`MQR_SINR_W-1:0] hold_sinr_reg;
  reg [             `MQR_TAG_W-1:0] hold_tag_reg;
  reg                               hold_last_reg;
  reg                               hold_eos_reg;
  reg [         `MQR_RE_LEFT_W-1:0] hold_left_reg;
  reg [           `MQR_LAYER_W-1:0] hold_last_layer_reg;
  reg [              `MQR_MOD_W-1:0] hold_mod0_reg;
  reg [              `MQR_MOD_W-1:0] hold_mod1_reg;
  reg [           `MQR_LAYER_W-1:0] layer_reg;
  reg [                COUNT_W-1:0] outstanding_reg;

  wire issue = hold_valid_reg && !outstanding_reg[COUNT_W-1];
  wire issue_last = issue && (hold_eos_reg || (layer_reg == hold_last_layer_reg));
  wire fifo_pop;

  assign s_eq_ready = rst_n && (!hold_valid_reg || issue_last);
  wire accept = s_eq_valid && s_eq_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      layer_reg      <= {`MQR_LAYER_W{1'b0}};
    end else begin
      if (accept) begin
        hold_valid_reg <= !in_stale;
        layer_reg      <= {`MQR_LAYER_W{1'b0}};
      end else if (issue_last) begin
        hold_valid_reg <= 1'b0;
      end else if (issue) begin
        layer_reg <= layer_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      hold_sym_reg        <= s_eq_sym;
      hold_sinr_reg       <= s_eq_sinr;
      hold_tag_reg        <= s_eq_tag;
      hold_last_reg       <= s_eq_last;
      hold_eos_reg        <= s_eq_eos;
      hold_left_reg       <= s_eq_left;
      hold_last_layer_reg <= in_last_layer;
      hold_mod0_reg       <= `MQR_CTX_MOD0(in_fields);
      hold_mod1_reg       <= `MQR_CTX_MOD1(in_fields);
    end
  end

  // codeword of the issued layer
  reg [`MQR_MOD_W-1:0] layer_mod;

  always @(*) begin
    case (hold_last_layer_reg)
      2'd0: layer_mod = hold_mod0_reg;
      2'd1: layer_mod = (layer_reg == 2'd0) ? hold_mod0_reg : hold_mod1_reg;
      2'd2: layer_mod = (layer_reg == 2'd0) ? hold_mod0_reg : hold_mod1_reg;
      default: layer_mod = (layer_reg <= 2'd1) ? hold_mod0_reg : hold_mod1_reg;
    endcase
  end

  // beats issued and not yet popped
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {COUNT_W{1'b0}};
    end else if (issue && !fifo_pop) begin
      outstanding_reg <= outstanding_reg + 1'b1;
    end else if (fifo_pop && !issue) begin
      outstanding_reg <= outstanding_reg - 1'b1;
    end
  end

  // issued layer; the slot keeps only the bits that the build's layer count
  // needs, because descriptor checks hold the layer below MAX_LAYERS
  localparam integer SLOT_W = (MAX_LAYERS > 2) ? 2 : 1;
  wire [SLOT_W-1:0] layer_slot = layer_reg[SLOT_W-1:0];

  wire signed [`MQR_EQ_W-1:0] issue_i = hold_sym_reg[(2*layer_slot)*`MQR_EQ_W+:`MQR_EQ_W];
  wire signed [`MQR_EQ_W-1:0] issue_q = hold_sym_reg[(2*layer_slot+1)*`MQR_EQ_W+:`MQR_EQ_W];
  wire [`MQR_SINR_W-1:0] issue_sinr = hold_sinr_reg[layer_slot*`MQR_SINR_W+:`MQR_SINR_W];

  wire [`MQR_LLR_USER_W-1:0] issue_user;
  assign issue_user[`MQR_LLR_USER_CARRIER_LSB] = `MQR_TAG_CARRIER(hold_tag_reg);
  assign issue_user[`MQR_LLR_USER_SF_LSB+:`MQR_SF_W] = `MQR_TAG_SF(hold_tag_reg);
  assign issue_user[`MQR_LLR_USER_SYM_LSB+:`MQR_SYM_W] = `MQR_TAG_SYM(hold_tag_reg);
  assign issue_user[`MQR_LLR_USER_LAYER_LSB+:`MQR_LAYER_W] = layer_reg;

  wire issue_group_last = hold_eos_reg || (layer_reg == hold_last_layer_reg);
  wire [META_W-1:0] issue_meta = {
    hold_eos_reg,
    issue_group_last,
    issue_group_last && hold_last_reg && !hold_eos_reg,
    layer_mod,
    issue_user,
    `MQR_TAG_CTX(hold_tag_reg),
    hold_left_reg
  };

  // metadata and weight alongside the dimension pipelines
  reg [META_W-1:0] meta_pipe_reg[1:PIPE_STAGES];
  reg [PIPE_STAGES:1] valid_pipe_reg;
  reg [`MQR_SINR_W+`MQR_LLR_SCALE_W-1:0] weight1_reg;
  reg [39:0] weight2_reg;
  reg [15:0] weight_reg[4:9];
  reg [15:0] constant;
  reg [15:0] constant_reg;
  reg [40:0] weight2_rounded;
  integer stage;

  always @(*) begin
    case (layer_mod)
      `MQR_MOD_QPSK:  constant = 16'd32768;
      `MQR_MOD_16QAM: constant = 16'd6554;
      `MQR_MOD_64QAM: constant = 16'd1560;
      default:        constant = 16'd386;
    endcase
  end

  always @(*) begin
    weight2_rounded = {1'b0, weight2_reg} + 41'd131072;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {PIPE_STAGES{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[PIPE_STAGES-1:1], issue};
    end
  end

  always @(posedge clk) begin
    meta_pipe_reg[1] <= issue_meta;
    for (stage = 2; stage <= PIPE_STAGES; stage = stage + 1) begin
      meta_pipe_reg[stage] <= meta_pipe_reg[stage-1];
    end

    weight1_reg <= issue_sinr * cfg_llr_scale;
    constant_reg <= constant;
    weight2_reg <= weight1_reg * constant_reg;
    weight_reg[4] <= (weight2_rounded[40:18] > 23'd65535) ? 16'hffff : weight2_rounded[33:18];
    for (stage = 5; stage <= 9; stage = stage + 1) begin
      weight_reg[stage] <= weight_reg[stage-1];
    end
  end

  wire [4*DELTA_W-1:0] delta_i;
  wire [4*DELTA_W-1:0] delta_q;

  mqr_dm_dim u_dim_i (
      .clk  (clk),
      .x    (issue_i),
      .mod  (layer_mod),
      .delta(delta_i)
  );

  mqr_dm_dim u_dim_q (
      .clk  (clk),
      .x    (issue_q),
      .mod  (layer_mod),
      .delta(delta_q)
  );

  // llr products, bit i from dimension i mod 2, level bit i/2; the weight is
  // split into bytes so that each stage holds one narrow multiply or one add
  reg signed [33:0] partial_low_reg [0:7];
  reg signed [33:0] partial_high_reg[0:7];
  reg signed [40:0] llr_product_reg [0:7];
  reg        [ 7:0] llr_reg         [0:7];
  reg signed [40:0] rounded         [0:7];
  reg signed [DELTA_W-1:0] delta_bit[0:7];
  integer llr;

  always @(*) begin
    for (llr = 0; llr < 8; llr = llr + 1) begin
      if (llr % 2 == 0) begin
        delta_bit[llr] = delta_i[(llr/2)*DELTA_W+:DELTA_W];
      end else begin
        delta_bit[llr] = delta_q[(llr/2)*DELTA_W+:DELTA_W];
      end
    end
  end

  // one copy of the weight per llr keeps the fan-out of each register low;
  // keep stops synthesis from joining the copies again
  reg [15:0] weight_copy_reg[0:7];

  (* keep *)
  always @(posedge clk) begin
    for (llr = 0; llr < 8; llr = llr + 1) begin
      weight_copy_reg[llr] <= weight_reg[9];
    end
  end

  always @(posedge clk) begin
    for (llr = 0; llr < 8; llr = llr + 1) begin
      partial_low_reg[llr]  <= delta_bit[llr] * $signed({1'b0, weight_copy_reg[llr][7:0]});
      partial_high_reg[llr] <= delta_bit[llr] * $signed({1'b0, weight_copy_reg[llr][15:8]});
    end
  end

  always @(posedge clk) begin
    for (llr = 0; llr < 8; llr = llr + 1) begin
      llr_product_reg[llr] <= ({{7{partial_high_reg[llr][33]}}, partial_high_reg[llr]} <<< 8) +
          {{7{partial_low_reg[llr][33]}}, partial_low_reg[llr]};
    end
  end

  // products from -2^15 to 2^15 - 1 round to 0. their flags are taken from
  // the product bits, not from the sum, to keep them off the rounding adder
  reg [7:0] small_positive;
  reg [7:0] small_negative;
  reg [7:0] product_zero;

  always @(*) begin
    for (llr = 0; llr < 8; llr = llr + 1) begin
      rounded[llr] = (llr_product_reg[llr] + 41'sd32768) >>> 16;
      small_positive[llr] = (llr_product_reg[llr][40:15] == 26'd0);
      small_negative[llr] = &llr_product_reg[llr][40:15];
      product_zero[llr] = small_positive[llr] && (llr_product_reg[llr][14:0] == 15'd0);
    end
  end

  // a zero llr from a non-zero product takes the product's sign
  always @(posedge clk) begin
    for (llr = 0; llr < 8; llr = llr + 1) begin
      if (rounded[llr] > 41'sd127) begin
        llr_reg[llr] <= 8'sd127;
      end else if (rounded[llr] < -41'sd127) begin
        llr_reg[llr] <= -8'sd127;
      end else if (small_negative[llr]) begin
        llr_reg[llr] <= -8'sd1;
      end else if (small_positive[llr] && !product_zero[llr]) begin
        llr_reg[llr] <= 8'sd1;
      end else begin
        llr_reg[llr] <= rounded[llr][7:0];
      end
    end
  end

  // beat assembly
  wire [META_W-1:0] out_meta = meta_pipe_reg[PIPE_STAGES];
  wire out_eos = out_meta[META_W-1];
  wire [`MQR_MOD_W-1:0] out_mod = out_meta[META_W-4-:`MQR_MOD_W];
  reg [7:0] out_keep;
  reg [63:0] out_data;

  always @(*) begin
    case (out_mod)
      `MQR_MOD_QPSK:  out_keep = 8'h03;
      `MQR_MOD_16QAM: out_keep = 8'h0f;
      `MQR_MOD_64QAM: out_keep = 8'h3f;
      default:        out_keep = 8'hff;
    endcase
    if (out_eos) begin
      out_keep = 8'h00;
    end
    for (llr = 0; llr < 8; llr = llr + 1) begin
      out_data[llr*8+:8] = out_keep[llr] ? llr_reg[llr] : 8'h00;
    end
  end

  wire [BEAT_W-1:0] fifo_in = {
    out_meta[META_W-1:META_W-3], out_meta[META_W-4-`MQR_MOD_W:0], out_keep, out_data
  };
  wire [BEAT_W-1:0] fifo_out;
  wire fifo_valid;
  wire fifo_in_ready;
  wire [COUNT_W-1:0] fifo_level;

  mqr_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(BEAT_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(valid_pipe_reg[PIPE_STAGES]),
      .s_ready(fifo_in_ready),
      .s_data (fifo_in),
      .m_valid(fifo_valid),
      .m_ready(m_dm_ready),
      .m_data (fifo_out),
      .level  (fifo_level)
  );

  assign fifo_pop        = fifo_valid && m_dm_ready;
  assign m_dm_valid      = fifo_valid;
  assign m_dm_data       = fifo_out[63:0];
  assign m_dm_keep       = fifo_out[71:64];
  assign m_dm_left       = fifo_out[72+:`MQR_RE_LEFT_W];
  assign m_dm_ctx        = fifo_out[72+`MQR_RE_LEFT_W+:`MQR_CTX_W];
  assign m_dm_user       = fifo_out[72+`MQR_RE_LEFT_W+`MQR_CTX_W+:`MQR_LLR_USER_W];
  assign m_dm_last       = fifo_out[BEAT_W-3];
  assign m_dm_group_last = fifo_out[BEAT_W-2];
  assign m_dm_eos        = fifo_out[BEAT_W-1];

  assign dm_busy = hold_valid_reg || (outstanding_reg != {COUNT_W{1'b0}});

endmodule
