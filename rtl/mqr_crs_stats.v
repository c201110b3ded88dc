`include "mqr_defs.vh"

module mqr_crs_stats #(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4,
    parameter integer NOISE_ACC_W = 62,
    parameter integer ACC_W = 60
) (
    input wire clk,
    input wire rst_n,
    input wire [NUM_CARRIERS-1:0] clear,

    input wire [NUM_CARRIERS-1:0] cfg_input_en,
    input wire [NUM_CARRIERS-1:0] cfg_epoch,
    input wire [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,

    input wire pass_keep,
    input wire [`MQR_TAG_W-1:0] act_tag,
    input wire act_group1,
    input wire act_two_ports,
    input wire [`MQR_EST_SLOT_W-1:0] act_slot,
    input wire [`MQR_EXP_W-1:0] act_exp,
    input wire [`MQR_EXP_W-1:0] act_prev_exp,
    input wire [NOISE_ACC_W-1:0] pass_noise,
    input wire [ACC_W-1:0] pass_freq_i,
    input wire [ACC_W-1:0] pass_freq_q,
    input wire [ACC_W-1:0] pass_time_i,
    input wire [ACC_W-1:0] pass_time_q,
    input wire [ACC_W-1:0] pass_rsrp,
    input wire [ACC_W-1:0] pass_rssi,

    output wire combine_publish,
    output wire [`MQR_CARRIER_W-1:0] publish_carrier,
    output wire publish_group1,
    output wire [`MQR_EST_SLOT_W-1:0] publish_slot,
    output wire [`MQR_NOISE_W-1:0] publish_noise,

    output reg [NUM_CARRIERS-1:0] prev_valid_reg,
    output reg [NUM_CARRIERS*`MQR_CTX_W-1:0] prev_ctx_reg,
    output reg [NUM_CARRIERS*`MQR_SF_W-1:0] prev_sf_reg,

    output wire [NUM_CARRIERS-1:0] est_done,
    output wire [NUM_CARRIERS*`MQR_SYM_W-1:0] est_done_sym,
    output wire [NUM_CARRIERS*`MQR_CTX_W-1:0] est_done_ctx,
    output wire [NUM_CARRIERS*`MQR_EST_SLOT_W-1:0] est_done_slot,
    output wire [NUM_CARRIERS-1:0] crs_stat_valid,
    output wire [NUM_CARRIERS*`MQR_TAG_W-1:0] crs_stat_tag,
    output wire [NUM_CARRIERS*2*20-1:0] crs_stat_freq,
    output wire [NUM_CARRIERS*2*20-1:0] crs_stat_time,
    output wire [NUM_CARRIERS-1:0] crs_meas_valid,
    output wire [NUM_CARRIERS*32-1:0] crs_meas_rsrp,
    output wire [NUM_CARRIERS*32-1:0] crs_meas_rssi,

    output wire [NUM_CARRIERS-1:0] busy
);

  localparam integer NC = NUM_CARRIERS;
  localparam integer NA = NUM_ANTENNAS;
  localparam integer TAG_W = `MQR_TAG_W;
  localparam integer EXP_W = `MQR_EXP_W;
  localparam integer CTX_W = `MQR_CTX_FIELD_W;

  `include "mqr_slot.vh"

  // symbol record kept for the combine
  localparam integer REQ_SLOT_LSB = 0;
  localparam integer REQ_TWO_PORTS = REQ_SLOT_LSB + `MQR_EST_SLOT_W;
  localparam integer REQ_GROUP1 = REQ_TWO_PORTS + 1;
  localparam integer REQ_TAG_LSB = REQ_GROUP1 + 1;
  localparam integer REQ_W = REQ_TAG_LSB + TAG_W;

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

  wire [`MQR_CARRIER_W-1:0] act_carrier = `MQR_TAG_CARRIER(act_tag);
  wire [`MQR_ANT_W-1:0] act_ant = `MQR_TAG_ANT(act_tag);
  wire [31:0] act_lane = {{(32 - `MQR_CARRIER_W - `MQR_ANT_W) {1'b0}}, act_carrier, act_ant};
  wire [REQ_W-1:0] act_record = {act_tag, act_group1, act_two_ports, act_slot};

  // per antenna partial sums of each carrier
  reg [NC*NA*NOISE_ACC_W-1:0] part_noise_reg;
  reg [NC*NA*ACC_W-1:0] part_freq_i_reg;
  reg [NC*NA*ACC_W-1:0] part_freq_q_reg;
  reg [NC*NA*ACC_W-1:0] part_time_i_reg;
  reg [NC*NA*ACC_W-1:0] part_time_q_reg;
  reg [NC*NA*ACC_W-1:0] part_rsrp_reg;
  reg [NC*NA*ACC_W-1:0] part_rssi_reg;
  reg [NC*NA*EXP_W-1:0] part_exp_reg;
  reg [NC*NA*EXP_W-1:0] part_prev_exp_reg;
  reg [NC*REQ_W-1:0] part_req_reg;
  reg [NC*3-1:0] part_count_reg;
  reg [NC-1:0] combine_req_reg;

  wire [2:0] act_count = part_count_reg[carrier_slot(NC, act_carrier)*3+:3];
  wire act_complete = (act_count == NA[2:0] - 3'd1);

  always @(posedge clk) begin
    if (pass_keep) begin
      part_noise_reg[act_lane*NOISE_ACC_W+:NOISE_ACC_W] <= pass_noise;
      part_freq_i_reg[act_lane*ACC_W+:ACC_W]            <= pass_freq_i;
      part_freq_q_reg[act_lane*ACC_W+:ACC_W]            <= pass_freq_q;
      part_time_i_reg[act_lane*ACC_W+:ACC_W]            <= pass_time_i;
      part_time_q_reg[act_lane*ACC_W+:ACC_W]            <= pass_time_q;
      part_rsrp_reg[act_lane*ACC_W+:ACC_W]              <= pass_rsrp;
      part_rssi_reg[act_lane*ACC_W+:ACC_W]              <= pass_rssi;
      part_exp_reg[act_lane*EXP_W+:EXP_W]               <= act_exp;
      part_prev_exp_reg[act_lane*EXP_W+:EXP_W]          <= act_prev_exp;
    end
    if (pass_keep && (act_ant == {`MQR_ANT_W{1'b0}})) begin
      part_req_reg[act_carrier*REQ_W+:REQ_W] <= act_record;
    end
  end

  // combine arbitration
  wire combine_busy;
  wire combine_done;
  reg [`MQR_CARRIER_W-1:0] combine_carrier_reg;
  reg combine_active_reg;
  wire combine_pick = (NC > 1) && !combine_req_reg[0];
  wire [`MQR_CARRIER_W-1:0] combine_sel = combine_active_reg ? combine_carrier_reg : combine_pick;
  wire combine_start = !combine_active_reg && (|combine_req_reg);
  wire [REQ_W-1:0] combine_req = part_req_reg[carrier_slot(NC, combine_sel)*REQ_W+:REQ_W];
  wire [TAG_W-1:0] combine_tag = combine_req[REQ_TAG_LSB+:TAG_W];
  wire [`MQR_CTX_W-1:0] combine_ctx_sel = `MQR_TAG_CTX(combine_tag);
  wire [CTX_W-1:0] combine_ctx;
  assign combine_ctx = ctx_table[{carrier_slot(NC, combine_sel), combine_ctx_sel}*CTX_W+:CTX_W];
  wire combine_group1 = combine_req[REQ_GROUP1];
  wire combine_stale = stale_tag(combine_tag, cfg_input_en, cfg_epoch);

  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      part_count_reg      <= {(NC * 3) {1'b0}};
      combine_req_reg     <= {NC{1'b0}};
      combine_active_reg  <= 1'b0;
      combine_carrier_reg <= {`MQR_CARRIER_W{1'b0}};
      prev_valid_reg      <= {NC{1'b0}};
    end else begin
      if (pass_keep) begin
        if (act_complete) begin
          part_count_reg[act_carrier*3+:3] <= 3'd0;
          combine_req_reg[act_carrier]     <= 1'b1;
        end else begin
          part_count_reg[act_carrier*3+:3] <= act_count + 3'd1;
        end
      end
      if (combine_start) begin
        combine_active_reg <= 1'b1;
        combine_carrier_reg <= combine_sel;
        combine_req_reg[combine_sel] <= 1'b0;
      end else if (combine_done) begin
        combine_active_reg <= 1'b0;
        if (!combine_stale && !combine_group1) begin
          prev_valid_reg[combine_carrier_reg] <= 1'b1;
        end
      end
      for (k = 0; k < NC; k = k + 1) begin
        if (clear[k]) begin
          part_count_reg[k*3+:3] <= 3'd0;
          combine_req_reg[k]     <= 1'b0;
          prev_valid_reg[k]      <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (combine_done && !combine_stale && !combine_group1) begin
      prev_ctx_reg[combine_carrier_reg*`MQR_CTX_W+:`MQR_CTX_W] <= combine_ctx_sel;
      prev_sf_reg[combine_carrier_reg*`MQR_SF_W+:`MQR_SF_W]    <= `MQR_TAG_SF(combine_tag);
    end
  end

  wire [`MQR_NOISE_W-1:0] combine_noise;
  wire [39:0] combine_freq;
  wire [39:0] combine_time;
  wire [31:0] combine_rsrp;
  wire [31:0] combine_rssi;

  mqr_crs_combine #(
      .NUM_ANTENNAS(NA),
      .NOISE_ACC_W (NOISE_ACC_W),
      .ACC_W       (ACC_W)
  ) u_combine (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (combine_start),
      .bw        (`MQR_CTX_BW(combine_ctx)),
      .two_ports (combine_req[REQ_TWO_PORTS]),
      .noise_acc (part_noise_reg[carrier_slot(NC, combine_sel)*NA*NOISE_ACC_W+:NA*NOISE_ACC_W]),
      .freq_i_acc(part_freq_i_reg[carrier_slot(NC, combine_sel)*NA*ACC_W+:NA*ACC_W]),
      .freq_q_acc(part_freq_q_reg[carrier_slot(NC, combine_sel)*NA*ACC_W+:NA*ACC_W]),
      .time_i_acc(part_time_i_reg[carrier_slot(NC, combine_sel)*NA*ACC_W+:NA*ACC_W]),
      .time_q_acc(part_time_q_reg[carrier_slot(NC, combine_sel)*NA*ACC_W+:NA*ACC_W]),
      .rsrp_acc  (part_rsrp_reg[carrier_slot(NC, combine_sel)*NA*ACC_W+:NA*ACC_W]),
      .rssi_acc  (part_rssi_reg[carrier_slot(NC, combine_sel)*NA*ACC_W+:NA*ACC_W]),
      .exp_cur   (part_exp_reg[carrier_slot(NC, combine_sel)*NA*EXP_W+:NA*EXP_W]),
      .exp_prev  (part_prev_exp_reg[carrier_slot(NC, combine_sel)*NA*EXP_W+:NA*EXP_W]),
      .busy      (combine_busy),
      .done_reg  (combine_done),
      .noise_reg (combine_noise),
      .freq_reg  (combine_freq),
      .time_reg  (combine_time),
      .rsrp_reg  (combine_rsrp),
      .rssi_reg  (combine_rssi)
  );

  assign combine_publish = combine_done && !combine_stale;
  assign publish_carrier = combine_carrier_reg;
  assign publish_group1  = combine_group1;
  assign publish_slot    = combine_req[REQ_SLOT_LSB+:`MQR_EST_SLOT_W];
  assign publish_noise   = combine_noise;

  // outputs per carrier
  reg [NC-1:0] done_valid_reg;
  reg [NC*`MQR_SYM_W-1:0] done_sym_reg;
  reg [NC*`MQR_CTX_W-1:0] done_ctx_reg;
  reg [NC*`MQR_EST_SLOT_W-1:0] done_slot_reg;
  reg [NC-1:0] stat_valid_reg;
  reg [NC*TAG_W-1:0] stat_tag_reg;
  reg [NC*40-1:0] stat_freq_reg;
  reg [NC*40-1:0] stat_time_reg;
  reg [NC*32-1:0] meas_rsrp_reg;
  reg [NC*32-1:0] meas_rssi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= {NC{1'b0}};
      stat_valid_reg <= {NC{1'b0}};
    end else begin
      done_valid_reg <= {NC{1'b0}};
      stat_valid_reg <= {NC{1'b0}};
      if (combine_publish) begin
        done_valid_reg[combine_carrier_reg] <= 1'b1;
        stat_valid_reg[combine_carrier_reg] <= !combine_group1;
      end
    end
  end

  always @(posedge clk) begin
    if (combine_publish) begin
      done_sym_reg[combine_carrier_reg*`MQR_SYM_W+:`MQR_SYM_W] <= `MQR_TAG_SYM(combine_tag);
      done_ctx_reg[combine_carrier_reg*`MQR_CTX_W+:`MQR_CTX_W] <= combine_ctx_sel;
      done_slot_reg[combine_carrier_reg*`MQR_EST_SLOT_W+:`MQR_EST_SLOT_W] <= combine_req[REQ_SLOT_LSB+:`MQR_EST_SLOT_W];
      if (!combine_group1) begin
        stat_tag_reg[combine_carrier_reg*TAG_W+:TAG_W] <= {
          combine_tag[TAG_W-1:`MQR_TAG_ANT_LSB+`MQR_ANT_W],
          {`MQR_ANT_W{1'b0}},
          combine_tag[0+:`MQR_TAG_ANT_LSB]
        };
        stat_freq_reg[combine_carrier_reg*40+:40] <= combine_freq;
        stat_time_reg[combine_carrier_reg*40+:40] <= combine_time;
        meas_rsrp_reg[combine_carrier_reg*32+:32] <= combine_rsrp;
        meas_rssi_reg[combine_carrier_reg*32+:32] <= combine_rssi;
      end
    end
  end

  assign est_done       = done_valid_reg;
  assign est_done_sym   = done_sym_reg;
  assign est_done_ctx   = done_ctx_reg;
  assign est_done_slot  = done_slot_reg;
  assign crs_stat_valid = stat_valid_reg;
  assign crs_stat_tag   = stat_tag_reg;
  assign crs_stat_freq  = stat_freq_reg;
  assign crs_stat_time  = stat_time_reg;
  assign crs_meas_valid = stat_valid_reg;
  assign crs_meas_rsrp  = meas_rsrp_reg;
  assign crs_meas_rssi  = meas_rssi_reg;

  // work held per carrier
  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_busy
      assign busy[c] = (part_count_reg[c*3+:3] != 3'd0) || combine_req_reg[c] ||
          (combine_active_reg && (combine_carrier_reg == c)) || done_valid_reg[c];
    end
  endgenerate

endmodule
