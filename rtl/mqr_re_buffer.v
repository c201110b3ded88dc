`include "mqr_defs.vh"

module mqr_re_buffer #(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CARRIERS-1:0] cfg_input_en,
    input wire [NUM_CARRIERS-1:0] cfg_epoch,
    input wire [NUM_CARRIERS*`MQR_CELL_ID_W-1:0] cfg_cell_id,
    input wire [NUM_CARRIERS-1:0] cfg_cp_ext,
    input wire [NUM_CARRIERS-1:0] cfg_tdd,
    input wire [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,

    input wire s_bin_valid,
    input wire [2*`MQR_FFT_BIN_W-1:0] s_bin_data,
    input wire [`MQR_BIN_IDX_W-1:0] s_bin_index,
    input wire s_bin_first,
    input wire s_bin_last,
    input wire s_bin_eos,
    input wire [`MQR_TAG_W-1:0] s_bin_tag,
    output wire [NUM_CARRIERS*NUM_ANTENNAS-1:0] rb_slot_free,
    input wire [NUM_CARRIERS*NUM_ANTENNAS-1:0] fft_slot_take,

    output wire m_crs_valid,
    output wire [`MQR_EST_RE_W-1:0] m_crs_data,
    output wire [`MQR_CRS_IDX_W-1:0] m_crs_idx,
    output wire [`MQR_PORT_W-1:0] m_crs_port,
    output wire m_crs_last,
    output wire [`MQR_TAG_W-1:0] m_crs_tag,

    input wire [NUM_CARRIERS-1:0] est_done,
    input wire [NUM_CARRIERS*`MQR_SYM_W-1:0] est_done_sym,
    input wire [NUM_CARRIERS*`MQR_CTX_W-1:0] est_done_ctx,
    input wire [NUM_CARRIERS*`MQR_EST_SLOT_W-1:0] est_done_slot,
    input wire [NUM_CARRIERS-1:0] est_release,

    output wire [NUM_CARRIERS-1:0] m_re_valid,
    input wire [NUM_CARRIERS-1:0] m_re_ready,
    output wire [NUM_CARRIERS*NUM_ANTENNAS*`MQR_RE_W-1:0] m_re_data,
    output wire [NUM_CARRIERS*NUM_ANTENNAS*`MQR_EXP_W-1:0] m_re_exp,
    output wire [NUM_CARRIERS*`MQR_SC_W-1:0] m_re_sc,
    output wire [NUM_CARRIERS*`MQR_TAG_W-1:0] m_re_tag,
    output wire [NUM_CARRIERS-1:0] m_re_last,
    output wire [NUM_CARRIERS-1:0] m_re_eos,
    output wire [NUM_CARRIERS*`MQR_RE_LEFT_W-1:0] m_re_left,
    output wire [NUM_CARRIERS*`MQR_MAX_PORTS*`MQR_EST_SLOT_W-1:0] m_re_est_slot,

    output wire [NUM_CARRIERS-1:0] rb_busy
);

  localparam integer NC = NUM_CARRIERS;
  localparam integer NA = NUM_ANTENNAS;
  localparam integer TAG_W = `MQR_TAG_W;
  localparam integer SC_W = `MQR_SC_W;
  localparam integer ADDR_W = 13;
  localparam integer BANK_DEPTH = `MQR_RB_SLOTS * `MQR_NSC_MAX / 2;
  localparam integer DELAY = 5;
  localparam integer CRS_DELAY = 3;
  localparam integer CTX_SET_W = `MQR_NUM_CTX * `MQR_CTX_FIELD_W;
  localparam integer EST_W = `MQR_MAX_PORTS * `MQR_EST_SLOT_W;

  // carrier clear
  reg  [NC-1:0] epoch_seen_reg;
  wire [NC-1:0] clear = ~cfg_input_en | (cfg_epoch ^ epoch_seen_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_seen_reg <= {NC{1'b0}};
    end else begin
      epoch_seen_reg <= cfg_epoch;
    end
  end

  // bin mapping
  wire map_valid;
  wire map_used;
  wire map_first;
  wire map_last;
  wire map_eos;
  wire [TAG_W-1:0] map_tag;
  wire [2*`MQR_FFT_BIN_W-1:0] map_data;
  wire map_bank;
  wire [SC_W-1:0] map_offset;
  wire [`MQR_BIN_IDX_W-1:0] map_phase;
  wire crs_hit;
  wire [`MQR_PORT_W-1:0] crs_port;
  wire [`MQR_CRS_IDX_W-1:0] crs_idx;

  mqr_rb_bin_map #(
      .NUM_CARRIERS(NC)
  ) u_bin_map (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_input_en  (cfg_input_en),
      .cfg_epoch     (cfg_epoch),
      .cfg_cell_id   (cfg_cell_id),
      .ctx_table     (ctx_table),
      .s_bin_valid   (s_bin_valid),
      .s_bin_data    (s_bin_data),
      .s_bin_index   (s_bin_index),
      .s_bin_first   (s_bin_first),
      .s_bin_last    (s_bin_last),
      .s_bin_eos     (s_bin_eos),
      .s_bin_tag     (s_bin_tag),
      .map_valid_reg (map_valid),
      .map_used_reg  (map_used),
      .map_first_reg (map_first),
      .map_last_reg  (map_last),
      .map_eos_reg   (map_eos),
      .map_tag_reg   (map_tag),
      .map_data_reg  (map_data),
      .map_bank_reg  (map_bank),
      .map_offset_reg(map_offset),
      .map_phase_reg (map_phase),
      .crs_hit_reg   (crs_hit),
      .crs_port_reg  (crs_port),
      .crs_idx_reg   (crs_idx)
  );

  // ramp removal
  wire [  `MQR_EST_RE_W-1:0] rot_crs;
  wire [`MQR_RE_STORE_W-1:0] rot_store;

  mqr_rb_ramp u_ramp (
      .clk             (clk),
      .s_data          (map_data),
      .s_phase         (map_phase),
      .m_crs_data_reg  (rot_crs),
      .m_store_data_reg(rot_store)
  );

  // sideband alongside the rotator
  reg [DELAY-1:0] side_valid_reg;
  reg [DELAY-1:0] side_used_reg;
  reg [DELAY-1:0] side_first_reg;
  reg [DELAY-1:0] side_last_reg;
  reg [DELAY-1:0] side_eos_reg;
  reg [DELAY-1:0] side_bank_reg;
  reg [DELAY*TAG_W-1:0] side_tag_reg;
  reg [DELAY*SC_W-1:0] side_offset_reg;
  reg [CRS_DELAY-1:0] side_crs_reg;
  reg [CRS_DELAY*`MQR_PORT_W-1:0] side_port_reg;
  reg [CRS_DELAY*`MQR_CRS_IDX_W-1:0] side_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      side_valid_reg <= {DELAY{1'b0}};
      side_used_reg  <= {DELAY{1'b0}};
      side_crs_reg   <= {CRS_DELAY{1'b0}};
    end else begin
      side_valid_reg <= {side_valid_reg[DELAY-2:0], map_valid};
      side_used_reg  <= {side_used_reg[DELAY-2:0], map_valid && map_used};
      side_crs_reg   <= {side_crs_reg[CRS_DELAY-2:0], crs_hit};
    end
  end

  always @(posedge clk) begin
    side_first_reg  <= {side_first_reg[DELAY-2:0], map_first};
    side_last_reg   <= {side_last_reg[DELAY-2:0], map_last};
    side_eos_reg    <= {side_eos_reg[DELAY-2:0], map_eos};
    side_bank_reg   <= {side_bank_reg[DELAY-2:0], map_bank};
    side_tag_reg    <= {side_tag_reg[0+:(DELAY-1)*TAG_W], map_tag};
    side_offset_reg <= {side_offset_reg[0+:(DELAY-1)*SC_W], map_offset};
    side_port_reg   <= {side_port_reg[0+:(CRS_DELAY-1)*`MQR_PORT_W], crs_port};
    side_idx_reg    <= {side_idx_reg[0+:(CRS_DELAY-1)*`MQR_CRS_IDX_W], crs_idx};
  end

  // write stage
  wire w_valid = side_valid_reg[DELAY-1];
  wire w_used = side_used_reg[DELAY-1];
  wire w_first = side_first_reg[DELAY-1];
  wire w_last = side_last_reg[DELAY-1];
  wire w_eos = side_eos_reg[DELAY-1];
  wire w_bank = side_bank_reg[DELAY-1];
  wire [TAG_W-1:0] w_tag = side_tag_reg[(DELAY-1)*TAG_W+:TAG_W];
  wire [SC_W-1:0] w_offset = side_offset_reg[(DELAY-1)*SC_W+:SC_W];
  wire w_crs = side_crs_reg[CRS_DELAY-1];
  wire [`MQR_PORT_W-1:0] w_port = side_port_reg[(CRS_DELAY-1)*`MQR_PORT_W+:`MQR_PORT_W];
  wire [`MQR_CRS_IDX_W-1:0] w_idx = side_idx_reg[(CRS_DELAY-1)*`MQR_CRS_IDX_W+:`MQR_CRS_IDX_W];
  wire [`MQR_CARRIER_W-1:0] w_carrier = `MQR_TAG_CARRIER(w_tag);
  wire [`MQR_ANT_W-1:0] w_ant = `MQR_TAG_ANT(w_tag);

  // crs handoff, one re held back to mark the last of the symbol
  reg hold_valid_reg;
  reg hold_flush_reg;
  reg [`MQR_EST_RE_W-1:0] hold_data_reg;
  reg [`MQR_CRS_IDX_W-1:0] hold_idx_reg;
  reg [`MQR_PORT_W-1:0] hold_port_reg;
  reg [TAG_W-1:0] hold_tag_reg;
  reg crs_valid_reg;
  reg crs_last_reg;
  reg [`MQR_EST_RE_W-1:0] crs_data_reg;
  reg [`MQR_CRS_IDX_W-1:0] crs_idx_reg;
  reg [`MQR_PORT_W-1:0] crs_port_reg;
  reg [TAG_W-1:0] crs_tag_reg;

  // a cleared carrier holds no crs re, because the rest of its symbol never comes to flush it
  wire [NC-1:0] w_carrier_clear;
  wire [NC-1:0] hold_carrier_clear;
  wire new_crs = w_used && w_crs && !(|w_carrier_clear);
  wire symbol_end = w_valid && w_last && !w_eos;
  wire hold_drop = hold_valid_reg && (|hold_carrier_clear);
  wire hold_emit = hold_valid_reg && !hold_drop && (new_crs || hold_flush_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      hold_flush_reg <= 1'b0;
      crs_valid_reg  <= 1'b0;
    end else begin
      crs_valid_reg <= hold_emit;
      if (new_crs) begin
        hold_valid_reg <= 1'b1;
        hold_flush_reg <= symbol_end;
      end else if (hold_emit || hold_drop) begin
        hold_valid_reg <= 1'b0;
        hold_flush_reg <= 1'b0;
      end else if (symbol_end && hold_valid_reg) begin
        hold_flush_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (new_crs) begin
      hold_data_reg <= rot_crs;
      hold_idx_reg  <= w_idx;
      hold_port_reg <= w_port;
      hold_tag_reg  <= w_tag;
    end
    crs_last_reg <= hold_flush_reg;
    crs_data_reg <= hold_data_reg;
    crs_idx_reg  <= hold_idx_reg;
    crs_port_reg <= hold_port_reg;
    crs_tag_reg  <= hold_tag_reg;
  end

  assign m_crs_valid = crs_valid_reg;
  assign m_crs_data  = crs_data_reg;
  assign m_crs_idx   = crs_idx_reg;
  assign m_crs_port  = crs_port_reg;
  assign m_crs_last  = crs_last_reg;
  assign m_crs_tag   = crs_tag_reg;

  // per carrier ring, reader and slot stores
  wire [NC-1:0] reader_busy;

  genvar c, a;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_carrier
      wire [NA*3-1:0] wr_slot;
      wire rd_en;
      wire rd_bank;
      wire [ADDR_W-1:0] rd_addr;
      wire [NA*`MQR_RE_STORE_W-1:0] rd_data;
      wire carrier_hit = (w_carrier == c);

      assign w_carrier_clear[c] = carrier_hit && clear[c];
      assign hold_carrier_clear[c] = (`MQR_TAG_CARRIER(hold_tag_reg) == c) && clear[c];

      mqr_rb_lane_reader #(
          .NUM_ANTENNAS(NA),
          .ADDR_W      (ADDR_W)
      ) u_reader (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (clear[c]),
          .cfg_input_en (cfg_input_en[c]),
          .cfg_cell_id  (cfg_cell_id[c*`MQR_CELL_ID_W+:`MQR_CELL_ID_W]),
          .cfg_cp_ext   (cfg_cp_ext[c]),
          .cfg_tdd      (cfg_tdd[c]),
          .ctx_table    (ctx_table[c*CTX_SET_W+:CTX_SET_W]),
          .ev_valid     (w_valid && carrier_hit),
          .ev_ant       (w_ant),
          .ev_first     (w_first),
          .ev_last      (w_last),
          .ev_eos       (w_eos),
          .ev_tag       (w_tag),
          .wr_slot      (wr_slot),
          .wr_hit       (w_used && carrier_hit),
          .wr_bank      (w_bank),
          .fft_slot_take(fft_slot_take[c*NA+:NA]),
          .rb_slot_free (rb_slot_free[c*NA+:NA]),
          .est_done     (est_done[c]),
          .est_done_sym (est_done_sym[c*`MQR_SYM_W+:`MQR_SYM_W]),
          .est_done_ctx (est_done_ctx[c*`MQR_CTX_W+:`MQR_CTX_W]),
          .est_done_slot(est_done_slot[c*`MQR_EST_SLOT_W+:`MQR_EST_SLOT_W]),
          .est_release  (est_release[c]),
          .rd_en        (rd_en),
          .rd_bank      (rd_bank),
          .rd_addr      (rd_addr),
          .rd_data      (rd_data),
          .m_re_valid   (m_re_valid[c]),
          .m_re_ready   (m_re_ready[c]),
          .m_re_data    (m_re_data[c*NA*`MQR_RE_W+:NA*`MQR_RE_W]),
          .m_re_exp     (m_re_exp[c*NA*`MQR_EXP_W+:NA*`MQR_EXP_W]),
          .m_re_sc      (m_re_sc[c*SC_W+:SC_W]),
          .m_re_tag     (m_re_tag[c*TAG_W+:TAG_W]),
          .m_re_last    (m_re_last[c]),
          .m_re_eos     (m_re_eos[c]),
          .m_re_left    (m_re_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]),
          .m_re_est_slot(m_re_est_slot[c*EST_W+:EST_W]),
          .busy         (reader_busy[c])
      );

      for (a = 0; a < NA; a = a + 1) begin : g_antenna
        wire [2:0] slot = wr_slot[a*3+:3];
        wire [ADDR_W-1:0] slot_base = {1'b0, slot, 9'd0} + {4'd0, slot, 6'd0} + {6'd0, slot, 4'd0} +
            {7'd0, slot, 3'd0};
        wire lane_write = w_used && carrier_hit && (w_ant == a) && !clear[c];

        mqr_rb_slot_store #(
            .BANK_DEPTH(BANK_DEPTH),
            .ADDR_W    (ADDR_W)
        ) u_store (
            .clk    (clk),
            .wr_en  (lane_write),
            .wr_bank(w_bank),
            .wr_addr(slot_base + {{(ADDR_W - SC_W) {1'b0}}, w_offset}),
            .wr_data(rot_store),
            .rd_en  (rd_en),
            .rd_bank(rd_bank),
            .rd_addr(rd_addr),
            .rd_data(rd_data[a*`MQR_RE_STORE_W+:`MQR_RE_STORE_W])
        );
      end

      // pipeline occupancy of this carrier
      reg pipe_busy;
      integer stage;
      always @(*) begin
        pipe_busy = map_valid && (`MQR_TAG_CARRIER(map_tag) == c);
        for (stage = 0; stage < DELAY; stage = stage + 1) begin
          if (side_valid_reg[stage] && (side_tag_reg[stage*TAG_W+`MQR_TAG_CARRIER_LSB+:`MQR_CARRIER_W] == c)) begin
            pipe_busy = 1'b1;
          end
        end
        if (hold_valid_reg && (`MQR_TAG_CARRIER(hold_tag_reg) == c)) begin
          pipe_busy = 1'b1;
        end
      end

      assign rb_busy[c] = reader_busy[c] || pipe_busy;
    end
  endgenerate

endmodule
