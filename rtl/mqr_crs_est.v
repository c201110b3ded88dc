`include "mqr_defs.vh"

module mqr_crs_est #(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CARRIERS-1:0] cfg_input_en,
    input wire [NUM_CARRIERS-1:0] cfg_epoch,
    input wire [NUM_CARRIERS*`MQR_CELL_ID_W-1:0] cfg_cell_id,
    input wire [NUM_CARRIERS-1:0] cfg_cp_ext,
    input wire [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,

    input wire s_crs_valid,
    input wire [`MQR_EST_RE_W-1:0] s_crs_data,
    input wire [`MQR_CRS_IDX_W-1:0] s_crs_idx,
    input wire [`MQR_PORT_W-1:0] s_crs_port,
    input wire s_crs_last,
    input wire [`MQR_TAG_W-1:0] s_crs_tag,

    output wire [NUM_CARRIERS-1:0] est_done,
    output wire [NUM_CARRIERS*`MQR_SYM_W-1:0] est_done_sym,
    output wire [NUM_CARRIERS*`MQR_CTX_W-1:0] est_done_ctx,
    output wire [NUM_CARRIERS*`MQR_EST_SLOT_W-1:0] est_done_slot,

    input wire [NUM_CARRIERS-1:0] est_rd_en,
    input wire [NUM_CARRIERS*(`MQR_PORT_W+`MQR_EST_SLOT_W+`MQR_CRS_IDX_W)-1:0] est_rd_addr,
    output wire [NUM_CARRIERS*NUM_ANTENNAS*`MQR_EST_RE_W-1:0] est_rd_data,
    output wire [NUM_CARRIERS*NUM_ANTENNAS*`MQR_EXP_W-1:0] est_rd_exp,
    output wire [NUM_CARRIERS*`MQR_NOISE_W-1:0] est_rd_noise,

    output wire [NUM_CARRIERS-1:0] crs_stat_valid,
    output wire [NUM_CARRIERS*`MQR_TAG_W-1:0] crs_stat_tag,
    output wire [NUM_CARRIERS*2*20-1:0] crs_stat_freq,
    output wire [NUM_CARRIERS*2*20-1:0] crs_stat_time,

    output wire [NUM_CARRIERS-1:0] crs_meas_valid,
    output wire [NUM_CARRIERS*32-1:0] crs_meas_rsrp,
    output wire [NUM_CARRIERS*32-1:0] crs_meas_rssi,

    output wire [NUM_CARRIERS-1:0] est_busy
);

  localparam integer NC = NUM_CARRIERS;
  localparam integer NA = NUM_ANTENNAS;
  localparam integer TAG_W = `MQR_TAG_W;
  localparam integer RE_W = `MQR_EST_RE_W;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer IDX_W = `MQR_CRS_IDX_W;
  localparam integer CTX_W = `MQR_CTX_FIELD_W;
  localparam integer NOISE_ACC_W = 62;
  localparam integer ACC_W = 60;
  localparam integer IN_DEPTH = 32;
  localparam integer IN_W = TAG_W + 1 + `MQR_PORT_W + IDX_W + RE_W;
  localparam integer IN_COUNT_W = 6;
  localparam integer SEQ_LEN = 448;
  localparam integer SEQ_ID_W = `MQR_CELL_ID_W + `MQR_CARRIER_W + `MQR_SF_W + `MQR_SYM_W + 1;
  localparam integer SYM_ID_W = `MQR_CARRIER_W + `MQR_ANT_W + `MQR_CTX_W + `MQR_SYM_W + 1;
  localparam integer NRB_W = 7;

  // sideband of a crs re through the least squares pipeline
  localparam integer SIDE_NRB_LSB = 0;
  localparam integer SIDE_TWO_PORTS = SIDE_NRB_LSB + NRB_W;
  localparam integer SIDE_GROUP1 = SIDE_TWO_PORTS + 1;
  localparam integer SIDE_BANK = SIDE_GROUP1 + 1;
  localparam integer SIDE_SLOT_LSB = SIDE_BANK + 1;
  localparam integer SIDE_M_LSB = SIDE_SLOT_LSB + `MQR_EST_SLOT_W;
  localparam integer SIDE_PORT_LSB = SIDE_M_LSB + IDX_W;
  localparam integer SIDE_LAST = SIDE_PORT_LSB + `MQR_PORT_W;
  localparam integer SIDE_FIRST = SIDE_LAST + 1;
  localparam integer SIDE_TAG_LSB = SIDE_FIRST + 1;
  localparam integer SIDE_W = SIDE_TAG_LSB + TAG_W;

  // residual pass request
  localparam integer REQ_SLOT_LSB = 0;
  localparam integer REQ_NRB_LSB = REQ_SLOT_LSB + `MQR_EST_SLOT_W;
  localparam integer REQ_GROUP1 = REQ_NRB_LSB + NRB_W;
  localparam integer REQ_TWO_PORTS = REQ_GROUP1 + 1;
  localparam integer REQ_BANK = REQ_TWO_PORTS + 1;
  localparam integer REQ_TAG_LSB = REQ_BANK + 1;
  localparam integer REQ_W = REQ_TAG_LSB + TAG_W;
  localparam integer SCRATCH_BANKS = 2;
  localparam integer SCRATCH_DEPTH = 1 << IDX_W;
  localparam integer MACRO_256X64 = 6;
  // lanes are numbered {carrier, antenna}, which stays below NC * NA with one
  // carrier or with four antennas
  localparam integer LANE_W = $clog2(NC * NA);

  `include "mqr_slot.vh"

  `include "mqr_nrb.vh"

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

  // exponent of a crs word, whose six low bits are fraction bits
  localparam [EXP_W-1:0] WORD_FRAC = `MQR_FFT_BIN_FRAC;

  function [EXP_W-1:0] word_exp;
    input [TAG_W-1:0] tag;
    begin
      word_exp = `MQR_TAG_EXP(tag) - WORD_FRAC;
    end
  endfunction

  function stale_tag;
    input [TAG_W-1:0] tag;
    input [NC-1:0] input_en;
    input [NC-1:0] epoch;
    reg [`MQR_CARRIER_W-1:0] carrier;
    begin
      carrier   = carrier_slot(NC, `MQR_TAG_CARRIER(tag));
      stale_tag = (`MQR_TAG_EPOCH(tag) != epoch[carrier]) || !input_en[carrier];
    end
  endfunction

  // input queue
  wire in_push = s_crs_valid && !stale_tag(s_crs_tag, cfg_input_en, cfg_epoch);
  wire in_ready;
  wire in_valid;
  wire in_pop;
  wire [IN_W-1:0] in_head;
  wire [$clog2(IN_DEPTH+1)-1:0] in_level;

  mqr_fifo #(
      .DEPTH(IN_DEPTH),
      .WIDTH(IN_W)
  ) u_in_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(in_push),
      .s_ready(in_ready),
      .s_data ({s_crs_tag, s_crs_last, s_crs_port, s_crs_idx, s_crs_data}),
      .m_valid(in_valid),
      .m_ready(in_pop),
      .m_data (in_head),
      .level  (in_level)
  );

  wire [RE_W-1:0] head_data = in_head[0+:RE_W];
  wire [IDX_W-1:0] head_m = in_head[RE_W+:IDX_W];
  wire [`MQR_PORT_W-1:0] head_port = in_head[RE_W+IDX_W+:`MQR_PORT_W];
  wire head_last = in_head[RE_W+IDX_W+`MQR_PORT_W];
  wire [TAG_W-1:0] head_tag = in_head[RE_W+IDX_W+`MQR_PORT_W+1+:TAG_W];
  wire [`MQR_CARRIER_W-1:0] head_carrier = `MQR_TAG_CARRIER(head_tag);
  wire head_stale = stale_tag(head_tag, cfg_input_en, cfg_epoch);
  wire [`MQR_CTX_W-1:0] head_ctx_sel = `MQR_TAG_CTX(head_tag);
  wire [CTX_W-1:0] head_ctx = ctx_table[{carrier_slot(NC, head_carrier), head_ctx_sel}*CTX_W+:CTX_W];
  wire [`MQR_SYM_W-1:0] head_sym = `MQR_TAG_SYM(head_tag);
  wire head_cp_ext = `MQR_TAG_CPEXT(head_tag);
  wire head_group1 = (head_port >= 2'd2);
  wire [`MQR_EST_SLOT_W-1:0] head_slot0 = head_cp_ext ?
      ((head_sym < 4'd3) ? 2'd0 : (head_sym < 4'd6) ? 2'd1 : (head_sym < 4'd9) ? 2'd2 : 2'd3) :
      ((head_sym < 4'd4) ? 2'd0 : (head_sym < 4'd7) ? 2'd1 : (head_sym < 4'd11) ? 2'd2 : 2'd3);
  wire [`MQR_EST_SLOT_W-1:0] head_slot1 = {
    head_ctx_sel[0], (head_sym >= (head_cp_ext ? 4'd7 : 4'd8))
  };
  wire [`MQR_CELL_ID_W-1:0] head_cell_id = cfg_cell_id[carrier_slot(NC, head_carrier)*`MQR_CELL_ID_W+:`MQR_CELL_ID_W];

  // the cell id is part of the key, because a carrier restarted under a new
  // cell can resume at the subframe and symbol of the kept sequence
  wire [SEQ_ID_W-1:0] head_seq_id = {head_cell_id, head_carrier, `MQR_TAG_SF(head_tag), head_sym, head_cp_ext};
  wire [SYM_ID_W-1:0] head_sym_id = {
    head_carrier, `MQR_TAG_ANT(head_tag), head_ctx_sel, head_sym, `MQR_TAG_EPOCH(head_tag)
  };

  // gold sequence of the head symbol
  reg seq_valid_reg;
  reg seq_pending_reg;
  reg [SEQ_ID_W-1:0] seq_id_reg;
  reg [SEQ_ID_W-1:0] seq_pending_id_reg;
  wire gold_busy;
  wire gold_done;
  wire [SEQ_LEN-1:0] gold_seq;
  wire seq_match = seq_valid_reg && (seq_id_reg == head_seq_id);
  wire gold_start = in_valid && !head_stale && !seq_match && !seq_pending_reg && !gold_busy;

  mqr_crs_gold #(
      .SEQ_LEN(SEQ_LEN)
  ) u_gold (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (gold_start),
      .cell_id(head_cell_id),
      .sf     (`MQR_TAG_SF(head_tag)),
      .sym    (head_sym),
      .cp_ext (head_cp_ext),
      .busy   (gold_busy),
      .done   (gold_done),
      .seq_reg(gold_seq)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_valid_reg   <= 1'b0;
      seq_pending_reg <= 1'b0;
    end else if (gold_start) begin
      seq_valid_reg   <= 1'b0;
      seq_pending_reg <= 1'b1;
    end else if (seq_pending_reg && gold_done) begin
      seq_valid_reg   <= 1'b1;
      seq_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (gold_start) begin
      seq_pending_id_reg <= head_seq_id;
    end
    if (seq_pending_reg && gold_done) begin
      seq_id_reg <= seq_pending_id_reg;
    end
  end

  // scratch banks for the residual pass
  reg bank_reg;
  reg [1:0] bank_full_reg;
  reg in_symbol_reg;
  reg [SYM_ID_W-1:0] cur_sym_id_reg;
  wire head_go = in_valid && !head_stale && seq_match && !bank_full_reg[bank_reg];
  assign in_pop = (in_valid && head_stale) || head_go;
  wire head_first = !in_symbol_reg || (cur_sym_id_reg != head_sym_id);
  wire [1:0] pass_bank_release;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_reg      <= 1'b0;
      bank_full_reg <= 2'b00;
      in_symbol_reg <= 1'b0;
    end else begin
      if (head_go) begin
        in_symbol_reg <= !head_last;
        if (head_last) begin
          bank_reg <= !bank_reg;
        end
      end
      bank_full_reg <= (bank_full_reg & ~pass_bank_release) |
          ((head_go && head_last) ? (bank_reg ? 2'b10 : 2'b01) : 2'b00);
    end
  end

  always @(posedge clk) begin
    if (head_go) begin
      cur_sym_id_reg <= head_sym_id;
    end
  end

  // sequence index stage
  reg prep_valid_reg;
  reg [RE_W-1:0] prep_data_reg;
  reg [7:0] prep_pair_reg;
  reg [SIDE_W-1:0] prep_side_reg;
  wire [6:0] head_nrb = nrb_of(`MQR_CTX_BW(head_ctx));
  wire [TAG_W-1:0] prep_tag = prep_side_reg[SIDE_TAG_LSB+:TAG_W];
  wire [8:0] head_pair = {1'b0, head_m} + 9'd110 - {2'b00, head_nrb};

  always @(posedge clk) begin
    if (!rst_n) begin
      prep_valid_reg <= 1'b0;
    end else begin
      prep_valid_reg <= head_go;
    end
  end

  always @(posedge clk) begin
    prep_data_reg <= head_data;
    prep_pair_reg <= head_pair[7:0];
    prep_side_reg <= {
      head_tag,
      head_first,
      head_last,
      head_port,
      head_m,
      head_group1 ? head_slot1 : head_slot0,
      bank_reg,
      head_group1,
      (`MQR_CTX_PORTS(head_ctx) != `MQR_PORTS_1),
      head_nrb
    };
  end

  // least squares
  wire [511:0] seq_padded = {{(512 - SEQ_LEN) {1'b0}}, gold_seq};
  wire ls_valid;
  wire [RE_W-1:0] ls_data;
  wire [SIDE_W-1:0] ls_side;

  mqr_crs_ls #(
      .SIDE_W(SIDE_W)
  ) u_ls (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (prep_valid_reg),
      .s_data     (prep_data_reg),
      .s_seq_even (seq_padded[{prep_pair_reg, 1'b0}]),
      .s_seq_odd  (seq_padded[{prep_pair_reg, 1'b1}]),
      .s_side     (prep_side_reg),
      .m_valid_reg(ls_valid),
      .m_data_reg (ls_data),
      .m_side_reg (ls_side)
  );

  // carriers inside the least squares pipeline
  reg [1:0] ls_flight_valid_reg;
  reg [2*`MQR_CARRIER_W-1:0] ls_flight_carrier_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ls_flight_valid_reg <= 2'b00;
    end else begin
      ls_flight_valid_reg <= {ls_flight_valid_reg[0], prep_valid_reg};
    end
  end

  always @(posedge clk) begin
    ls_flight_carrier_reg <= {ls_flight_carrier_reg[0+:`MQR_CARRIER_W], `MQR_TAG_CARRIER(prep_tag)};
  end

  wire [NRB_W-1:0] ls_nrb = ls_side[SIDE_NRB_LSB+:NRB_W];
  wire ls_two_ports = ls_side[SIDE_TWO_PORTS];
  wire ls_group1 = ls_side[SIDE_GROUP1];
  wire ls_bank = ls_side[SIDE_BANK];
  wire [`MQR_EST_SLOT_W-1:0] ls_slot = ls_side[SIDE_SLOT_LSB+:`MQR_EST_SLOT_W];
  wire [IDX_W-1:0] ls_m = ls_side[SIDE_M_LSB+:IDX_W];
  wire [`MQR_PORT_W-1:0] ls_port = ls_side[SIDE_PORT_LSB+:`MQR_PORT_W];
  wire ls_last = ls_side[SIDE_LAST];
  wire ls_first = ls_side[SIDE_FIRST];
  wire [TAG_W-1:0] ls_tag = ls_side[SIDE_TAG_LSB+:TAG_W];
  wire [`MQR_CARRIER_W-1:0] ls_carrier = `MQR_TAG_CARRIER(ls_tag);
  wire [`MQR_ANT_W-1:0] ls_ant = `MQR_TAG_ANT(ls_tag);

  // residual pass requests, one active and one waiting
  wire [REQ_W-1:0] ls_request = {ls_tag, ls_bank, ls_two_ports, ls_group1, ls_nrb, ls_slot};
  reg wait_valid_reg;
  reg [REQ_W-1:0] wait_req_reg;
  reg active_valid_reg;
  reg [REQ_W-1:0] active_req_reg;
  wire pass_busy;
  wire pass_done;
  wire pass_start = wait_valid_reg && !active_valid_reg;

  wire [`MQR_EST_SLOT_W-1:0] act_slot = active_req_reg[REQ_SLOT_LSB+:`MQR_EST_SLOT_W];
  wire act_group1 = active_req_reg[REQ_GROUP1];
  wire act_two_ports = active_req_reg[REQ_TWO_PORTS];
  wire act_bank = active_req_reg[REQ_BANK];
  wire [TAG_W-1:0] act_tag = active_req_reg[REQ_TAG_LSB+:TAG_W];
  wire [`MQR_CARRIER_W-1:0] act_carrier = `MQR_TAG_CARRIER(act_tag);
  wire [`MQR_ANT_W-1:0] act_ant = `MQR_TAG_ANT(act_tag);
  wire act_stale = stale_tag(act_tag, cfg_input_en, cfg_epoch);

  wire [TAG_W-1:0] wait_tag = wait_req_reg[REQ_TAG_LSB+:TAG_W];
  wire [`MQR_CARRIER_W-1:0] wait_carrier = `MQR_TAG_CARRIER(wait_tag);
  wire [`MQR_ANT_W-1:0] wait_ant = `MQR_TAG_ANT(wait_tag);
  wire wait_group1 = wait_req_reg[REQ_GROUP1];

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid_reg   <= 1'b0;
      active_valid_reg <= 1'b0;
    end else begin
      if (pass_start) begin
        active_valid_reg <= 1'b1;
      end else if (pass_done) begin
        active_valid_reg <= 1'b0;
      end
      if (ls_valid && ls_last) begin
        wait_valid_reg <= 1'b1;
      end else if (pass_start) begin
        wait_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ls_valid && ls_last) begin
      wait_req_reg <= ls_request;
    end
    if (pass_start) begin
      active_req_reg <= wait_req_reg;
    end
  end

  assign pass_bank_release = pass_done ? (act_bank ? 2'b10 : 2'b01) : 2'b00;

  // previous group 0 symbol of each carrier
  wire [NC-1:0] prev_valid;
  wire [NC*`MQR_CTX_W-1:0] prev_ctx_all;
  wire [NC*`MQR_SF_W-1:0] prev_sf_all;
  reg [NC*NA*EXP_W-1:0] prev_exp_reg;
  reg [EXP_W-1:0] pass_prev_exp_reg;
  wire [31:0] wait_lane = {{(32 - `MQR_CARRIER_W - `MQR_ANT_W) {1'b0}}, wait_carrier, wait_ant};
  wire [31:0] act_lane = {{(32 - `MQR_CARRIER_W - `MQR_ANT_W) {1'b0}}, act_carrier, act_ant};
  wire [LANE_W-1:0] wait_lane_index = wait_lane[LANE_W-1:0];
  wire [LANE_W-1:0] act_lane_index = act_lane[LANE_W-1:0];
  wire [`MQR_CTX_W-1:0] wait_ctx_sel = `MQR_TAG_CTX(wait_tag);
  wire [`MQR_SF_W-1:0] wait_sf = `MQR_TAG_SF(wait_tag);
  wire [`MQR_CTX_W-1:0] prev_ctx = prev_ctx_all[carrier_slot(NC, wait_carrier)*`MQR_CTX_W+:`MQR_CTX_W];
  wire [`MQR_SF_W-1:0] prev_sf = prev_sf_all[carrier_slot(NC, wait_carrier)*`MQR_SF_W+:`MQR_SF_W];
  wire wait_prev_valid = prev_valid[carrier_slot(NC, wait_carrier)];
  wire wait_prev_ok = !wait_group1 && wait_prev_valid && (prev_ctx == wait_ctx_sel) &&
      (prev_sf == wait_sf);

  always @(posedge clk) begin
    if (pass_start) begin
      pass_prev_exp_reg <= wait_prev_ok ? prev_exp_reg[wait_lane_index*EXP_W+:EXP_W] : {EXP_W{1'b0}};
    end
    if (pass_done && !act_group1 && !act_stale) begin
      prev_exp_reg[act_lane_index*EXP_W+:EXP_W] <= word_exp(act_tag);
    end
  end

  // scratch and previous-symbol memories
  wire [IDX_W-1:0] pass_rd_m;
  wire pass_rd_en;
  wire [RE_W-1:0] scratch_even;
  wire [RE_W-1:0] scratch_odd;
  wire [RE_W-1:0] prev_rd_data;
  wire prev_wr_en;
  wire [IDX_W-1:0] prev_wr_m;
  wire [RE_W-1:0] prev_wr_data;

  // one single-port array per bank and port parity serves both sides,
  // because a bank is written while it fills and the pass reads it only
  // after its last write, releasing it when done
  wire [SCRATCH_BANKS*2*RE_W-1:0] scratch_rdata;
  wire [SCRATCH_BANKS-1:0] scratch_read;
  wire [SCRATCH_BANKS-1:0] scratch_write;

  genvar b;
  genvar p;
  generate
    for (b = 0; b < SCRATCH_BANKS; b = b + 1) begin : g_scratch
      assign scratch_read[b]  = pass_rd_en && (act_bank == b);
      assign scratch_write[b] = ls_valid && (ls_bank == b);

      for (p = 0; p < 2; p = p + 1) begin : g_parity
        wire write = scratch_write[b] && (ls_port[0] == p);

        mqr_ram_sp #(
            .DEPTH(SCRATCH_DEPTH),
            .WIDTH(RE_W),
            .MACRO(MACRO_256X64)
        ) u_ram (
            .clk  (clk),
            .en   (write || scratch_read[b]),
            .we   (write),
            .addr (write ? ls_m : pass_rd_m),
            .wdata(ls_data),
            .rdata(scratch_rdata[(b*2+p)*RE_W+:RE_W])
        );
      end
    end
  endgenerate

  assign scratch_even = scratch_rdata[{act_bank, 1'b0}*RE_W+:RE_W];
  assign scratch_odd  = scratch_rdata[{act_bank, 1'b1}*RE_W+:RE_W];

  mqr_crs_prev #(
      .LANE_W(LANE_W)
  ) u_prev (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (pass_rd_en),
      .rd_lane(act_lane_index),
      .rd_m   (pass_rd_m),
      .rd_data(prev_rd_data),
      .wr_en  (prev_wr_en && !act_stale),
      .wr_lane(act_lane_index),
      .wr_m   (prev_wr_m),
      .wr_data(prev_wr_data)
  );

  // residual pass
  wire [NOISE_ACC_W-1:0] pass_noise;
  wire [ACC_W-1:0] pass_freq_i;
  wire [ACC_W-1:0] pass_freq_q;
  wire [ACC_W-1:0] pass_time_i;
  wire [ACC_W-1:0] pass_time_q;
  wire [ACC_W-1:0] pass_rsrp;
  wire [ACC_W-1:0] pass_rssi;

  mqr_crs_pass #(
      .NOISE_ACC_W(NOISE_ACC_W),
      .ACC_W      (ACC_W)
  ) u_pass (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (pass_start),
      .nrb         (wait_req_reg[REQ_NRB_LSB+:NRB_W]),
      .two_ports   (wait_req_reg[REQ_TWO_PORTS]),
      .group0      (!wait_group1),
      .prev_ok     (wait_prev_ok),
      .busy        (pass_busy),
      .rd_en       (pass_rd_en),
      .rd_m        (pass_rd_m),
      .rd_even     (scratch_even),
      .rd_odd      (scratch_odd),
      .rd_prev     (prev_rd_data),
      .prev_wr_en  (prev_wr_en),
      .prev_wr_m   (prev_wr_m),
      .prev_wr_data(prev_wr_data),
      .done_reg    (pass_done),
      .noise_acc   (pass_noise),
      .freq_i_acc  (pass_freq_i),
      .freq_q_acc  (pass_freq_q),
      .time_i_acc  (pass_time_i),
      .time_q_acc  (pass_time_q),
      .rsrp_acc    (pass_rsrp),
      .rssi_acc    (pass_rssi)
  );

  // per symbol combine and statistics
  wire pass_keep = pass_done && !act_stale;
  wire combine_publish;
  wire [`MQR_CARRIER_W-1:0] publish_carrier;
  wire publish_group1;
  wire [`MQR_EST_SLOT_W-1:0] publish_slot;
  wire [`MQR_NOISE_W-1:0] publish_noise;
  wire [NC-1:0] stats_busy;

  mqr_crs_stats #(
      .NUM_CARRIERS(NC),
      .NUM_ANTENNAS(NA),
      .NOISE_ACC_W (NOISE_ACC_W),
      .ACC_W       (ACC_W)
  ) u_stats (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .cfg_input_en   (cfg_input_en),
      .cfg_epoch      (cfg_epoch),
      .ctx_table      (ctx_table),
      .pass_keep      (pass_keep),
      .act_tag        (act_tag),
      .act_group1     (act_group1),
      .act_two_ports  (act_two_ports),
      .act_slot       (act_slot),
      .act_exp        (word_exp(act_tag)),
      .act_prev_exp   (pass_prev_exp_reg),
      .pass_noise     (pass_noise),
      .pass_freq_i    (pass_freq_i),
      .pass_freq_q    (pass_freq_q),
      .pass_time_i    (pass_time_i),
      .pass_time_q    (pass_time_q),
      .pass_rsrp      (pass_rsrp),
      .pass_rssi      (pass_rssi),
      .combine_publish(combine_publish),
      .publish_carrier(publish_carrier),
      .publish_group1 (publish_group1),
      .publish_slot   (publish_slot),
      .publish_noise  (publish_noise),
      .prev_valid_reg (prev_valid),
      .prev_ctx_reg   (prev_ctx_all),
      .prev_sf_reg    (prev_sf_all),
      .est_done       (est_done),
      .est_done_sym   (est_done_sym),
      .est_done_ctx   (est_done_ctx),
      .est_done_slot  (est_done_slot),
      .crs_stat_valid (crs_stat_valid),
      .crs_stat_tag   (crs_stat_tag),
      .crs_stat_freq  (crs_stat_freq),
      .crs_stat_time  (crs_stat_time),
      .crs_meas_valid (crs_meas_valid),
      .crs_meas_rsrp  (crs_meas_rsrp),
      .crs_meas_rssi  (crs_meas_rssi),
      .busy           (stats_busy)
  );

  // estimate stores
  reg [NC*IN_COUNT_W-1:0] in_count_reg;

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_carrier
      wire ls_here = ls_valid && (ls_carrier == c);

      mqr_crs_store #(
          .NUM_ANTENNAS(NA)
      ) u_store (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(ls_here),
          .wr_ant(ls_ant),
          .wr_port(ls_port),
          .wr_slot(ls_slot),
          .wr_m(ls_m),
          .wr_data(ls_data),
          .exp_wr_en(ls_here && ls_first),
          .exp_wr_group(ls_group1),
          .exp_wr_slot(ls_slot),
          .exp_wr_ant(ls_ant),
          .exp_wr_value(word_exp(ls_tag)),
          .noise_wr_en(combine_publish && (publish_carrier == c)),
          .noise_wr_group(publish_group1),
          .noise_wr_slot(publish_slot),
          .noise_wr_value(publish_noise),
          .rd_en(est_rd_en[c]),
          .rd_addr(est_rd_addr[c*(`MQR_PORT_W+`MQR_EST_SLOT_W+IDX_W)+:`MQR_PORT_W+`MQR_EST_SLOT_W+IDX_W]),
          .rd_data(est_rd_data[c*NA*RE_W+:NA*RE_W]),
          .rd_exp_reg(est_rd_exp[c*NA*EXP_W+:NA*EXP_W]),
          .rd_noise_reg(est_rd_noise[c*`MQR_NOISE_W+:`MQR_NOISE_W])
      );

      // work of this carrier in flight
      wire push_here = in_push && (`MQR_TAG_CARRIER(s_crs_tag) == c);
      wire pop_here = in_pop && (head_carrier == c);

      always @(posedge clk) begin
        if (!rst_n) begin
          in_count_reg[c*IN_COUNT_W+:IN_COUNT_W] <= {IN_COUNT_W{1'b0}};
        end else begin
          in_count_reg[c*IN_COUNT_W+:IN_COUNT_W] <= in_count_reg[c*IN_COUNT_W+:IN_COUNT_W] +
              {{(IN_COUNT_W - 1) {1'b0}}, push_here} - {{(IN_COUNT_W - 1) {1'b0}}, pop_here};
        end
      end

      wire prep_here = prep_valid_reg && (`MQR_TAG_CARRIER(prep_tag) == c);
      assign est_busy[c] = (in_count_reg[c*IN_COUNT_W+:IN_COUNT_W] != {IN_COUNT_W{1'b0}}) || prep_here ||
          (ls_flight_valid_reg[0] && (ls_flight_carrier_reg[0+:`MQR_CARRIER_W] == c)) ||
          (ls_flight_valid_reg[1] && (ls_flight_carrier_reg[`MQR_CARRIER_W+:`MQR_CARRIER_W] == c)) || ls_here ||
          (wait_valid_reg && (wait_carrier == c)) || (active_valid_reg && (act_carrier == c)) ||
          stats_busy[c];
    end
  endgenerate

endmodule
