`include "mqr_defs.vh"

module mqr_ctrl_desc_check #(
    parameter integer MAX_LAYERS = 4
) (
    // modulation 0, P_A and P_B take every value and are not looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`MQR_CTX_FIELD_W-1:0] desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        cp_ext,
    output wire                        legal
);

  localparam [`MQR_SF_W-1:0] SF_LAST = 4'd9;
  localparam [`MQR_CTX_CFI_W-1:0] CFI_MAX = 3'd4;

  wire [     `MQR_SF_W-1:0] sf = `MQR_CTX_SF(desc);
  wire [    `MQR_SYM_W-1:0] nsym = `MQR_CTX_NSYM(desc);
  wire [     `MQR_BW_W-1:0] bw = `MQR_CTX_BW(desc);
  wire [  `MQR_PORTS_W-1:0] ports = `MQR_CTX_PORTS(desc);
  wire [`MQR_CTX_CFI_W-1:0] cfi = `MQR_CTX_CFI(desc);
  wire [ `MQR_SCHEME_W-1:0] scheme = `MQR_CTX_SCHEME(desc);
  wire [  `MQR_LAYER_W-1:0] layers = `MQR_CTX_LAYERS(desc);
  wire [    `MQR_MOD_W-1:0] mod1 = `MQR_CTX_MOD1(desc);
  wire [`MQR_CTX_PMI_W-1:0] pmi = `MQR_CTX_PMI(desc);
  wire [  `MQR_NRB_MAX-1:0] rb = `MQR_CTX_RB(desc);

  reg                       nsym_ok;
  reg  [  `MQR_NRB_MAX-1:0] rb_allowed;
  reg                       combo_ok;

  wire                      sf_ok = (sf <= SF_LAST);
  wire                      bw_ok = (bw <= `MQR_BW_20M);
  wire                      ports_ok = (ports != 2'd3);
  wire                      cfi_ok = (cfi != 3'd0) && (cfi <= CFI_MAX) && ({1'b0, cfi} < nsym);
  wire                      rb_ok = ~|(rb & ~rb_allowed);
  wire                      layers_ok;

  generate
    if (MAX_LAYERS >= `MQR_MAX_LAYERS) begin : gen_all_layers
      assign layers_ok = 1'b1;
    end else begin : gen_layer_limit
      localparam integer LAYERS_LIMIT = MAX_LAYERS - 1;
      localparam [`MQR_LAYER_W-1:0] LAYERS_MAX = LAYERS_LIMIT[`MQR_LAYER_W-1:0];
      assign layers_ok = (layers <= LAYERS_MAX);
    end
  endgenerate

  // downlink symbol counts, full subframe and DwPTS
  always @(*) begin
    if (cp_ext) begin
      case (nsym)
        4'd3, 4'd5, 4'd8, 4'd9, 4'd10, 4'd12: nsym_ok = 1'b1;
        default: nsym_ok = 1'b0;
      endcase
    end else begin
      case (nsym)
        4'd3, 4'd6, 4'd9, 4'd10, 4'd11, 4'd12, 4'd14: nsym_ok = 1'b1;
        default: nsym_ok = 1'b0;
      endcase
    end
  end

  // resource blocks of the bandwidth
  always @(*) begin
    case (bw)
      `MQR_BW_1M4: rb_allowed = {{(`MQR_NRB_MAX - 6) {1'b0}}, {6{1'b1}}};
      `MQR_BW_3M: rb_allowed = {{(`MQR_NRB_MAX - 15) {1'b0}}, {15{1'b1}}};
      `MQR_BW_5M: rb_allowed = {{(`MQR_NRB_MAX - 25) {1'b0}}, {25{1'b1}}};
      `MQR_BW_10M: rb_allowed = {{(`MQR_NRB_MAX - 50) {1'b0}}, {50{1'b1}}};
      `MQR_BW_15M: rb_allowed = {{(`MQR_NRB_MAX - 75) {1'b0}}, {75{1'b1}}};
      default: rb_allowed = {`MQR_NRB_MAX{1'b1}};
    endcase
  end

  // scheme, ports, layers, precoder and second codeword
  always @(*) begin
    combo_ok = 1'b0;
    case (scheme)
      `MQR_SCHEME_SINGLE: begin
        combo_ok = (ports == `MQR_PORTS_1) && (layers == 2'd0) && (pmi == 4'd0) && (mod1 == 2'd0);
      end
      `MQR_SCHEME_TXDIV: begin
        combo_ok = (ports != `MQR_PORTS_1) && (layers == 2'd0) && (pmi == 4'd0) && (mod1 == 2'd0);
      end
      `MQR_SCHEME_CLSM: begin
        if (ports == `MQR_PORTS_2) begin
          if (layers == 2'd0) begin
            combo_ok = (pmi <= 4'd3) && (mod1 == 2'd0);
          end else begin
            combo_ok = (layers == 2'd1) && (pmi <= 4'd1);
          end
        end else if (ports == `MQR_PORTS_4) begin
          combo_ok = (layers != 2'd0) || (mod1 == 2'd0);
        end
      end
      default: begin
        if (ports == `MQR_PORTS_2) begin
          combo_ok = (layers == 2'd1) && (pmi == 4'd0);
        end else if (ports == `MQR_PORTS_4) begin
          combo_ok = (layers != 2'd0) && (pmi == 4'd0);
        end
      end
    endcase
  end

  assign legal = sf_ok && nsym_ok && bw_ok && ports_ok && cfi_ok && rb_ok && layers_ok && combo_ok;

endmodule
