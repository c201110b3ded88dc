`include "mqr_defs.vh"

module mqr_crs_gold #(
    parameter integer SEQ_LEN = 448
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [`MQR_CELL_ID_W-1:0] cell_id,
    input wire [`MQR_SF_W-1:0] sf,
    input wire [`MQR_SYM_W-1:0] sym,
    input wire cp_ext,

    output wire busy,
    output wire done,
    output reg [SEQ_LEN-1:0] seq_reg
);

  localparam integer CHUNK = 32;
  localparam integer CHUNKS = SEQ_LEN / CHUNK;
  localparam integer LFSR_W = 31;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_TERMS = 3'd1;
  localparam [2:0] ST_PRODUCT = 3'd2;
  localparam [2:0] ST_JUMP = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  reg [2:0] state_reg;
  reg [3:0] chunk_reg;

  // c_init terms
  reg [`MQR_SYM_W-1:0] sym_reg;
  reg [`MQR_SF_W-1:0] sf_reg;
  reg cp_ext_reg;
  reg [`MQR_CELL_ID_W-1:0] cell_id_reg;
  reg [7:0] term_reg;
  reg [9:0] id_odd_reg;
  reg [17:0] product_reg;
  reg [10:0] tail_reg;
  reg [LFSR_W-1:0] x1_reg;
  reg [LFSR_W-1:0] x2_reg;

  wire [`MQR_SYM_W-1:0] nsymb = cp_ext_reg ? 4'd6 : 4'd7;
  wire second_slot = (sym_reg >= nsymb);
  wire [`MQR_SYM_W-1:0] l = second_slot ? sym_reg - nsymb : sym_reg;
  wire [4:0] ns = {sf_reg, second_slot};
  wire [7:0] ns_term = {ns, 3'b000} - {3'b000, ns} + 8'd7;
  wire [30:0] c_init = {3'b000, product_reg, 10'd0} + {20'd0, tail_reg};
  wire [LFSR_W-1:0] x1_start;
  wire [LFSR_W-1:0] x2_start;

  mqr_crs_gold_jump u_jump (
      .c_init  (c_init),
      .x1_state(x1_start),
      .x2_state(x2_start)
  );

  // 32 steps of both registers per cycle
  reg [2*LFSR_W+CHUNK-LFSR_W-1:0] x1_ext;
  reg [2*LFSR_W+CHUNK-LFSR_W-1:0] x2_ext;
  integer i;
  always @(*) begin
    x1_ext = {(2 * LFSR_W + CHUNK - LFSR_W) {1'b0}};
    x2_ext = {(2 * LFSR_W + CHUNK - LFSR_W) {1'b0}};
    x1_ext[LFSR_W-1:0] = x1_reg;
    x2_ext[LFSR_W-1:0] = x2_reg;
    for (i = LFSR_W; i < LFSR_W + CHUNK; i = i + 1) begin
      x1_ext[i] = x1_ext[i-31] ^ x1_ext[i-28];
      x2_ext[i] = x2_ext[i-31] ^ x2_ext[i-30] ^ x2_ext[i-29] ^ x2_ext[i-28];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      chunk_reg <= 4'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_TERMS;
          end
        end
        ST_TERMS: state_reg <= ST_PRODUCT;
        ST_PRODUCT: state_reg <= ST_JUMP;
        ST_JUMP: begin
          state_reg <= ST_RUN;
          chunk_reg <= 4'd0;
        end
        ST_RUN: begin
          chunk_reg <= chunk_reg + 4'd1;
          if (chunk_reg == CHUNKS[3:0] - 4'd1) begin
            state_reg <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (start) begin
            state_reg <= ST_TERMS;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (start && ((state_reg == ST_IDLE) || (state_reg == ST_DONE))) begin
      sym_reg     <= sym;
      sf_reg      <= sf;
      cp_ext_reg  <= cp_ext;
      cell_id_reg <= cell_id;
    end
    if (state_reg == ST_TERMS) begin
      term_reg   <= ns_term + {4'd0, l} + 8'd1;
      id_odd_reg <= {cell_id_reg, 1'b1};
      tail_reg   <= {1'b0, cell_id_reg, 1'b0} + {10'd0, !cp_ext_reg};
    end
    if (state_reg == ST_PRODUCT) begin
      product_reg <= term_reg * id_odd_reg;
    end
    if (state_reg == ST_JUMP) begin
      x1_reg <= x1_start;
      x2_reg <= x2_start;
    end
    if (state_reg == ST_RUN) begin
      x1_reg  <= x1_ext[CHUNK+:LFSR_W];
      x2_reg  <= x2_ext[CHUNK+:LFSR_W];
      seq_reg <= {x1_ext[CHUNK-1:0] ^ x2_ext[CHUNK-1:0], seq_reg[SEQ_LEN-1:CHUNK]};
    end
  end

  assign busy = (state_reg != ST_IDLE) && (state_reg != ST_DONE);
  assign done = (state_reg == ST_DONE);

endmodule
