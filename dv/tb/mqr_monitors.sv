`include "mqr_defs.vh"

package mqr_monitors_pkg;

  class mon_fe_sample;
    longint data;
    int search;
    bit fill;
    int gain;
    int shift;
    int stamp;
    int lane;
    longint group;
  endclass

  class mon_srch_sample;
    int data;
    int stamp;
  endclass

  class mon_fft_symbol;
    logic [`MQR_TAG_W-1:0] tag;
    int seq;
    int occupancy;
    longint words[$];
  endclass

  class mon_token;
    logic [`MQR_TAG_W-1:0] tag;
    int seq;
  endclass

  class mon_rb_symbol;
    bit token;
    logic [`MQR_TAG_W-1:0] tag;
    logic [`MQR_CTX_FIELD_W-1:0] ctx;
    int cell_id;
    int tdd;
    logic [`MQR_RE_W-1:0] re[`MQR_MAX_ANTENNAS][`MQR_NSC_MAX];
    byte shift[`MQR_MAX_ANTENNAS][`MQR_NSC_MAX];
    int exp[`MQR_MAX_ANTENNAS];
    int started;
    int written;
    bit listed;
    int sc_list[$];
    int pos;
  endclass

  class mon_crs_beat;
    logic [`MQR_EST_RE_W-1:0] data;
    int idx;
    int port;
    logic [`MQR_TAG_W-1:0] tag;
    bit last;
  endclass

  class mon_crs_symbol;
    logic [`MQR_TAG_W-1:0] tag;
    int group;
    int nrb;
    int ports_code;
    int exp[`MQR_MAX_ANTENNAS];
    int h_re[`MQR_MAX_ANTENNAS][`MQR_MAX_PORTS][200];
    int h_im[`MQR_MAX_ANTENNAS][`MQR_MAX_PORTS][200];
  endclass

  class mon_re_beat;
    logic [`MQR_MAX_ANTENNAS*`MQR_RE_W-1:0] data;
    logic [`MQR_MAX_ANTENNAS*`MQR_EXP_W-1:0] exp;
    int sc;
    logic [`MQR_TAG_W-1:0] tag;
    bit last;
    bit eos;
    int left;
    logic [`MQR_MAX_PORTS*`MQR_EST_SLOT_W-1:0] est_slot;
  endclass

  class mon_ch_beat;
    int words[49];
    int sc;
    logic [`MQR_TAG_W-1:0] tag;
    bit last;
    bit eos;
    int left;
  endclass

  class mon_eq_beat;
    int x_re[`MQR_MAX_LAYERS];
    int x_im[`MQR_MAX_LAYERS];
    int sinr[`MQR_MAX_LAYERS];
    int sc;
    logic [`MQR_TAG_W-1:0] tag;
    bit last;
    bit eos;
    int left;
  endclass

  class mon_dm_beat;
    logic [63:0] data;
    logic [7:0] keep;
    bit last;
    logic [`MQR_LLR_USER_W-1:0] user;
    bit group_last;
    bit eos;
    int ctx;
    int left;
    int epoch;
    bit known_epoch;
    bit group_first;
    bit stale;
    int x_i;
    int x_q;
    int sinr;
    int mod;
  endclass

  // sss monitor totals, read by the search testbench for its verdict
  bit sss_monitor_on;
  int sss_compared;

  // channel of every RE as sent and as the most recent CRS symbol alone gives it, for the
  // accuracy tests; kind per port: 0 a CRS symbol of the group, 1 between two, 2 after the last
  typedef struct {
    int c;
    int sf;
    int sym;
    int sc;
    int kind[4];
    int got_re[16];
    int got_im[16];
    int got_exp[4];
    int recent_re[16];
    int recent_im[16];
    int recent_exp[4];
  } ip_accuracy_t;
  bit ip_accuracy_on = 0;
  ip_accuracy_t ip_accuracy[$];
  int sss_mismatched;

endpackage

module mqr_monitors
  import mqr_monitors_pkg::*;
#(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4,
    parameter integer MAX_LAYERS = NUM_ANTENNAS
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CARRIERS*NUM_ANTENNAS*`MQR_SAMPLE_W-1:0] s_axis_rx_tdata,
    input wire [              NUM_CARRIERS*NUM_ANTENNAS-1:0] s_axis_rx_tvalid,
    input wire [              NUM_CARRIERS*NUM_ANTENNAS-1:0] s_axis_rx_tready,

    input wire [                   NUM_CARRIERS-1:0] cfg_input_en,
    input wire [     NUM_CARRIERS*`MQR_GAIN_W-1:0] cfg_gain,
    input wire [    NUM_CARRIERS*`MQR_SHIFT_W-1:0] cfg_dc_shift,
    input wire [              `MQR_CARRIER_W-1:0] cfg_search_carrier,
    input wire [       NUM_CARRIERS*`MQR_BW_W-1:0] trk_rate,
    input wire [                   NUM_CARRIERS-1:0] cfg_epoch,
    input wire [  NUM_CARRIERS*`MQR_CELL_ID_W-1:0] cfg_cell_id,
    input wire [                   NUM_CARRIERS-1:0] cfg_tdd,
    input wire [NUM_CARRIERS*`MQR_LLR_SCALE_W-1:0] cfg_llr_scale,
    input wire [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,

    input wire                                 fe_valid,
    input wire                                 fe_ready,
    input wire [              `MQR_LANE_W-1:0] fe_lane,
    input wire [       `MQR_COND_SAMPLE_W-1:0] fe_data,
    input wire [             `MQR_COUNT_W-1:0] fe_time,
    input wire                                 fe_fill,
    input wire [NUM_CARRIERS*NUM_ANTENNAS-1:0] fe_overflow,

    input wire                     srch_valid,
    input wire [   `MQR_ANT_W-1:0] srch_ant,
    input wire [`MQR_SAMPLE_W-1:0] srch_data,
    input wire [ `MQR_COUNT_W-1:0] srch_time,

    input wire [NUM_CARRIERS-1:0] cfg_rx_en,
    input wire [NUM_CARRIERS*`MQR_FREQ_W-1:0] trk_freq,
    input wire [NUM_CARRIERS*19-1:0] cfg_frame_offset,
    input wire [NUM_CARRIERS*`MQR_FREQ_W-1:0] cfg_freq_init,
    input wire [NUM_CARRIERS*`MQR_BACKOFF_W-1:0] cfg_backoff,
    input wire [NUM_CARRIERS-1:0] cfg_cp_ext,
    input wire [NUM_CARRIERS*4-1:0] cfg_freq_gain_p,
    input wire [NUM_CARRIERS*4-1:0] cfg_freq_gain_i,
    input wire [NUM_CARRIERS*4-1:0] cfg_time_gain_p,
    input wire [NUM_CARRIERS*4-1:0] cfg_time_gain_i,
    input wire [NUM_CARRIERS*16-1:0] trk_timing,
    input wire [NUM_CARRIERS-1:0] trk_slip,

    input wire                          td_valid,
    input wire                          td_ready,
    input wire [       `MQR_LANE_W-1:0] td_lane,
    input wire [`MQR_COND_SAMPLE_W-1:0] td_data,
    input wire                          td_first,
    input wire                          td_last,
    input wire                          td_eos,
    input wire [        `MQR_TAG_W-1:0] td_tag,

    input wire                      bin_valid,
    input wire [`MQR_FFT_BIN_W*2-1:0] bin_data,
    input wire [ `MQR_BIN_IDX_W-1:0] bin_index,
    input wire                      bin_first,
    input wire                      bin_last,
    input wire                      bin_eos,
    input wire [     `MQR_TAG_W-1:0] bin_tag,
    input wire [    NUM_CARRIERS-1:0] fft_sat,

    input wire                      crs_valid,
    input wire [  `MQR_EST_RE_W-1:0] crs_data,
    input wire [ `MQR_CRS_IDX_W-1:0] crs_idx,
    input wire [    `MQR_PORT_W-1:0] crs_port,
    input wire                      crs_last,
    input wire [     `MQR_TAG_W-1:0] crs_tag,

    input wire [                NUM_CARRIERS-1:0] est_done,
    input wire [     NUM_CARRIERS*`MQR_SYM_W-1:0] est_done_sym,
    input wire [     NUM_CARRIERS*`MQR_CTX_W-1:0] est_done_ctx,
    input wire [NUM_CARRIERS*`MQR_EST_SLOT_W-1:0] est_done_slot,
    input wire [                NUM_CARRIERS-1:0] crs_stat_valid,
    input wire [     NUM_CARRIERS*`MQR_TAG_W-1:0] crs_stat_tag,
    input wire [               NUM_CARRIERS*40-1:0] crs_stat_freq,
    input wire [               NUM_CARRIERS*40-1:0] crs_stat_time,
    input wire [                NUM_CARRIERS-1:0] crs_meas_valid,
    input wire [               NUM_CARRIERS*32-1:0] crs_meas_rsrp,
    input wire [               NUM_CARRIERS*32-1:0] crs_meas_rssi,

    input wire [                                           NUM_CARRIERS-1:0] est_rd_en,
    input wire [NUM_CARRIERS*(`MQR_PORT_W+`MQR_EST_SLOT_W+`MQR_CRS_IDX_W)-1:0] est_rd_addr,
    input wire [             NUM_CARRIERS*NUM_ANTENNAS*`MQR_EST_RE_W-1:0] est_rd_data,
    input wire [                NUM_CARRIERS*NUM_ANTENNAS*`MQR_EXP_W-1:0] est_rd_exp,
    input wire [                            NUM_CARRIERS*`MQR_NOISE_W-1:0] est_rd_noise,

    input wire [                              NUM_CARRIERS-1:0] re_valid,
    input wire [                              NUM_CARRIERS-1:0] re_ready,
    input wire [       NUM_CARRIERS*NUM_ANTENNAS*`MQR_RE_W-1:0] re_data,
    input wire [      NUM_CARRIERS*NUM_ANTENNAS*`MQR_EXP_W-1:0] re_exp,
    input wire [                  NUM_CARRIERS*`MQR_SC_W-1:0] re_sc,
    input wire [                 NUM_CARRIERS*`MQR_TAG_W-1:0] re_tag,
    input wire [                              NUM_CARRIERS-1:0] re_last,
    input wire [                              NUM_CARRIERS-1:0] re_eos,
    input wire [             NUM_CARRIERS*`MQR_RE_LEFT_W-1:0] re_left,
    input wire [NUM_CARRIERS*`MQR_MAX_PORTS*`MQR_EST_SLOT_W-1:0] re_est_slot,

    input wire [                                        NUM_CARRIERS-1:0] ch_valid,
    input wire [                                        NUM_CARRIERS-1:0] ch_ready,
    input wire [                 NUM_CARRIERS*NUM_ANTENNAS*`MQR_RE_W-1:0] ch_y,
    input wire [                NUM_CARRIERS*NUM_ANTENNAS*`MQR_EXP_W-1:0] ch_y_exp,
    input wire [NUM_CARRIERS*NUM_ANTENNAS*`MQR_MAX_PORTS*`MQR_RE_W-1:0] ch_h,
    input wire [                NUM_CARRIERS*NUM_ANTENNAS*`MQR_EXP_W-1:0] ch_h_exp,
    input wire [                           NUM_CARRIERS*`MQR_NOISE_W-1:0] ch_noise,
    input wire [                              NUM_CARRIERS*`MQR_SC_W-1:0] ch_sc,
    input wire [                             NUM_CARRIERS*`MQR_TAG_W-1:0] ch_tag,
    input wire [                                        NUM_CARRIERS-1:0] ch_last,
    input wire [                                        NUM_CARRIERS-1:0] ch_eos,
    input wire [                         NUM_CARRIERS*`MQR_RE_LEFT_W-1:0] ch_left,

    input wire [                              NUM_CARRIERS-1:0] eq_valid,
    input wire [                              NUM_CARRIERS-1:0] eq_ready,
    input wire [NUM_CARRIERS*MAX_LAYERS*2*`MQR_EQ_W-1:0] eq_sym,
    input wire [  NUM_CARRIERS*MAX_LAYERS*`MQR_SINR_W-1:0] eq_sinr,
    input wire [                  NUM_CARRIERS*`MQR_SC_W-1:0] eq_sc,
    input wire [                 NUM_CARRIERS*`MQR_TAG_W-1:0] eq_tag,
    input wire [                              NUM_CARRIERS-1:0] eq_last,
    input wire [                              NUM_CARRIERS-1:0] eq_eos,
    input wire [             NUM_CARRIERS*`MQR_RE_LEFT_W-1:0] eq_left,
    input wire [                              NUM_CARRIERS-1:0] eq_meas_valid,
    input wire [                             NUM_CARRIERS*32-1:0] eq_meas_sinr,

    input wire [                    NUM_CARRIERS-1:0] dm_valid,
    input wire [                    NUM_CARRIERS-1:0] dm_ready,
    input wire [                 NUM_CARRIERS*64-1:0] dm_data,
    input wire [                  NUM_CARRIERS*8-1:0] dm_keep,
    input wire [                    NUM_CARRIERS-1:0] dm_last,
    input wire [    NUM_CARRIERS*`MQR_LLR_USER_W-1:0] dm_user,
    input wire [                    NUM_CARRIERS-1:0] dm_group_last,
    input wire [                    NUM_CARRIERS-1:0] dm_eos,
    input wire [        NUM_CARRIERS*`MQR_CTX_W-1:0] dm_ctx,
    input wire [    NUM_CARRIERS*`MQR_RE_LEFT_W-1:0] dm_left,

    input wire [                 63:0] m_axis_llr_tdata,
    input wire [                  7:0] m_axis_llr_tkeep,
    input wire                         m_axis_llr_tlast,
    input wire [`MQR_LLR_USER_W-1:0] m_axis_llr_tuser,
    input wire                         m_axis_llr_tvalid,
    input wire                         m_axis_llr_tready,

    input wire [             NUM_CARRIERS-1:0] arb_ctx_free,
    input wire [NUM_CARRIERS*`MQR_CTX_W-1:0] arb_ctx_free_ctx
);

  localparam integer NC = NUM_CARRIERS;
  localparam integer NA = NUM_ANTENNAS;
  localparam integer EST_ADDR_W = `MQR_PORT_W + `MQR_EST_SLOT_W + `MQR_CRS_IDX_W;

  localparam integer U_FFT = 0;
  localparam integer U_RB = 1;
  localparam integer U_CRS = 2;
  localparam integer U_IP = 3;
  localparam integer U_EQ = 4;
  localparam integer U_DM = 5;
  localparam integer U_ARB = 6;
  localparam integer U_STREAM = 7;
  localparam integer U_FE = 8;
  localparam integer U_TRK = 9;
  localparam integer UNITS = 10;

  `include "mqr_model_dpi.svh"

  string unit_name[UNITS] = '{"fft", "re_buffer", "crs_est", "interp", "equalizer", "demapper",
                              "arbiter", "streams", "frontend", "tracking"};
  bit enabled[UNITS];
  longint checks[UNITS];
  longint mismatches[UNITS];
  longint transactions[UNITS];
  int printed[UNITS];
  int max_print;
  bit debug;

  // report and compare

  function automatic void mismatch(input int unit, input longint txn, input string what,
                                   input string expected, input string got);
    mismatches[unit]++;
    if (printed[unit] < max_print) begin
      printed[unit]++;
      $error("%0t %s txn %0d %s: expected %s got %s", $time, unit_name[unit], txn, what, expected,
             got);
    end
  endfunction

  // MON_CHECK formats the text of a check only on a mismatch, to keep string
  // formatting out of the per-beat path. It expands to an if without else, so
  // it must not be the then-branch of an if that has an else
  string differ_expected;
  string differ_got;

  function automatic bit differs(input int unit, input logic [255:0] expected,
                                 input logic [255:0] got);
    checks[unit]++;
    if (expected === got) return 0;
    differ_expected = $sformatf("%0h", expected);
    differ_got = $sformatf("%0h", got);
    return 1;
  endfunction

`define MON_CHECK(unit, txn, what, expected, got) \
    if (differs(unit, expected, got)) mismatch(unit, txn, what, differ_expected, differ_got)

  function automatic void check(input int unit, input longint txn, input string what,
                                input logic [255:0] expected, input logic [255:0] got);
    `MON_CHECK(unit, txn, what, expected, got);
  endfunction

  function automatic void fail(input int unit, input longint txn, input string what);
    checks[unit]++;
    mismatch(unit, txn, what, "-", "-");
  endfunction

  // field helpers

  function automatic int sext(input logic [63:0] value, input int bits);
    logic [63:0] shifted;
    shifted = value << (64 - bits);
    return int'($signed(shifted) >>> (64 - bits));
  endfunction

  function automatic int tag_epoch(input logic [`MQR_TAG_W-1:0] tag);
    return int'(`MQR_TAG_EPOCH(tag));
  endfunction

  function automatic int tag_carrier(input logic [`MQR_TAG_W-1:0] tag);
    return int'(`MQR_TAG_CARRIER(tag));
  endfunction

  function automatic int tag_ant(input logic [`MQR_TAG_W-1:0] tag);
    return int'(`MQR_TAG_ANT(tag));
  endfunction

  function automatic int tag_ctx(input logic [`MQR_TAG_W-1:0] tag);
    return int'(`MQR_TAG_CTX(tag));
  endfunction

  function automatic int tag_sf(input logic [`MQR_TAG_W-1:0] tag);
    return int'(`MQR_TAG_SF(tag));
  endfunction

  function automatic int tag_sym(input logic [`MQR_TAG_W-1:0] tag);
    return int'(`MQR_TAG_SYM(tag));
  endfunction

  function automatic int tag_nsize(input logic [`MQR_TAG_W-1:0] tag);
    return int'(`MQR_TAG_NSIZE(tag));
  endfunction

  function automatic int tag_cpext(input logic [`MQR_TAG_W-1:0] tag);
    return int'(`MQR_TAG_CPEXT(tag));
  endfunction

  function automatic int tag_adv(input logic [`MQR_TAG_W-1:0] tag);
    return sext(64'(`MQR_TAG_ADV(tag)), `MQR_TAG_ADV_W);
  endfunction

  function automatic int tag_exp(input logic [`MQR_TAG_W-1:0] tag);
    return sext(64'(`MQR_TAG_EXP(tag)), `MQR_EXP_W);
  endfunction

  function automatic logic [`MQR_TAG_W-1:0] tag_without_exp(input logic [`MQR_TAG_W-1:0] tag);
    logic [`MQR_TAG_W-1:0] t;
    t = tag;
    t[`MQR_TAG_EXP_LSB+:`MQR_EXP_W] = '0;
    return t;
  endfunction

  function automatic logic [`MQR_TAG_W-1:0] tag_without_ant(input logic [`MQR_TAG_W-1:0] tag);
    logic [`MQR_TAG_W-1:0] t;
    t = tag;
    t[`MQR_TAG_ANT_LSB+:`MQR_ANT_W] = '0;
    return t;
  endfunction

  function automatic bit same_symbol(input logic [`MQR_TAG_W-1:0] a,
                                     input logic [`MQR_TAG_W-1:0] b);
    return tag_carrier(a) == tag_carrier(b) && tag_ctx(a) == tag_ctx(b) &&
        tag_epoch(a) == tag_epoch(b) && tag_sf(a) == tag_sf(b) && tag_sym(a) == tag_sym(b);
  endfunction

  function automatic logic [`MQR_CTX_FIELD_W-1:0] ctx_of(input int carrier, input int number);
    return ctx_table[(carrier*`MQR_NUM_CTX+number)*`MQR_CTX_FIELD_W+:`MQR_CTX_FIELD_W];
  endfunction

  function automatic bit stale(input int carrier, input int epoch);
    return !cfg_input_en[carrier] || cfg_epoch[carrier] != epoch[0];
  endfunction

  function automatic int nrb_of(input logic [`MQR_CTX_FIELD_W-1:0] ctx);
    case (int'(`MQR_CTX_BW(ctx)))
      0: return 6;
      1: return 15;
      2: return 25;
      3: return 50;
      4: return 75;
      default: return 100;
    endcase
  endfunction

  function automatic int ports_of(input logic [`MQR_CTX_FIELD_W-1:0] ctx);
    case (int'(`MQR_CTX_PORTS(ctx)))
      1: return 2;
      2: return 4;
      default: return 1;
    endcase
  endfunction

  function automatic int bit_reverse(input int value, input int bits);
    int r;
    r = 0;
    for (int i = 0; i < bits; i++) r |= ((value >> i) & 1) << (bits - 1 - i);
    return r;
  endfunction

  function automatic int re_i(input logic [`MQR_RE_W-1:0] value);
    return sext(64'(value[17:0]), 18);
  endfunction

  function automatic int re_q(input logic [`MQR_RE_W-1:0] value);
    return sext(64'(value[35:18]), 18);
  endfunction

  function automatic logic [`MQR_RE_W-1:0] re_pack(input int i, input int q);
    return {q[17:0], i[17:0]};
  endfunction

  function automatic int est_i(input logic [`MQR_EST_RE_W-1:0] value);
    return sext(64'(value[`MQR_EST_W-1:0]), `MQR_EST_W);
  endfunction

  function automatic int est_q(input logic [`MQR_EST_RE_W-1:0] value);
    return sext(64'(value[`MQR_EST_W+:`MQR_EST_W]), `MQR_EST_W);
  endfunction

  function automatic logic [`MQR_EST_RE_W-1:0] est_pack(input int i, input int q);
    return {q[`MQR_EST_W-1:0], i[`MQR_EST_W-1:0]};
  endfunction

  function automatic int bin_i(input logic [`MQR_FFT_BIN_W*2-1:0] value);
    return sext(64'(value[`MQR_FFT_BIN_W-1:0]), `MQR_FFT_BIN_W);
  endfunction

  function automatic int bin_q(input logic [`MQR_FFT_BIN_W*2-1:0] value);
    return sext(64'(value[`MQR_FFT_BIN_W+:`MQR_FFT_BIN_W]), `MQR_FFT_BIN_W);
  endfunction

  initial begin
    if (!$value$plusargs("mon_print=%d", max_print)) max_print = 20;
    debug = $test$plusargs("mon_debug");
    for (int u = 0; u < UNITS; u++) begin
      // plusargs match by prefix, so no switch name may begin with another
      enabled[u] = !$test$plusargs("mon_none") && !$test$plusargs({"mon_off_", unit_name[u]});
      checks[u] = 0;
      mismatches[u] = 0;
      transactions[u] = 0;
      printed[u] = 0;
    end
  end

  logic [NC-1:0] epoch_seen;
  logic [NC-1:0] input_en_seen;
  wire  [NC-1:0] carrier_clear = (cfg_epoch ^ epoch_seen) | (input_en_seen & ~cfg_input_en);

  always @(posedge clk) cycle_count <= cycle_count + 1;

  always @(posedge clk) begin
    epoch_seen <= cfg_epoch;
    input_en_seen <= cfg_input_en;
  end

  // front end: input samples in, conditioned samples on fe and decimated samples on srch

  localparam integer LANES = NC * NA;

  mon_fe_sample fe_arrived[LANES];
  mon_fe_sample fe_expect[LANES][$];
  // the model's estimates of every CRS symbol at est_done, when the testbench opens it
  int est_dump_file = 0;

  int fe_acc_i[LANES];
  int fe_acc_q[LANES];
  int fe_stamp[LANES];
  int fe_group_carrier;
  int fe_group_next;
  logic [`MQR_CARRIER_W-1:0] search_carrier_seen;
  logic [`MQR_BW_W-1:0] search_rate_seen;

  // half-band chain: the conditioned groups of every carrier, numbered from
  // reset, and the chain as a function of the whole groups it has taken.
  // Which group a flush leaves the chain on depends on the datapath's timing,
  // so after a flush the model finds the group from the stamp of the first
  // srch beat, and checks that it lies where the flush rule allows
  localparam integer HB_DEPTH = 1 << 17;
  // cycles from a group's input handshake to its exit from the datapath without
  // a backlog, and from the last cycle of a flush request to the clear, at most
  localparam integer HB_DATAPATH = 16;
  localparam integer HB_CLEAR = 20;
  localparam longint HB_NOT_OUT = 64'h7FFF_FFFF_FFFF_FFFF;

  int hb_hist[NC][`MQR_MAX_ANTENNAS][HB_DEPTH];
  int hb_hist_stamp[NC][HB_DEPTH];
  longint hb_hist_cycle[NC][HB_DEPTH];
  // the cycle of the group's antenna 0 beat on fe, after its exit from the datapath
  longint hb_hist_fe[NC][HB_DEPTH];
  longint hb_lane_groups[LANES];
  longint hb_groups[NC];

  typedef struct {
    int window_i[`MQR_MAX_ANTENNAS][4][11];
    int window_q[`MQR_MAX_ANTENNAS][4][11];
    bit phase[`MQR_MAX_ANTENNAS][4];
    int carrier;
    int rate;
    longint next;
  } hb_chain_t;

  hb_chain_t hb;
  bit hb_synced;
  longint cycle_count;
  // flush requests, each a run of cycles with the request seen, and the search carrier at its end
  localparam integer HB_REQUESTS = 64;
  longint hb_req_first[HB_REQUESTS];
  longint hb_req_last[HB_REQUESTS];
  int hb_req_carrier[HB_REQUESTS];
  longint hb_requests;
  bit hb_req_open;
  // requests before the sync of the chain in the model
  longint hb_sync_requests;
  // the output time being checked
  int hb_out[`MQR_MAX_ANTENNAS];
  int hb_out_stamp;
  int hb_out_next_ant;
  int hb_resyncs;
  int hb_in_flight;

  function automatic int sample_period(input int rate);
    case (rate)
      0: return 16;
      1: return 8;
      2: return 4;
      3: return 2;
      default: return 1;
    endcase
  endfunction

  function automatic void hb_clear(inout hb_chain_t chain);
    for (int a = 0; a < `MQR_MAX_ANTENNAS; a++)
      for (int k = 0; k < 4; k++) begin
        chain.phase[a][k] = 0;
        for (int i = 0; i < 11; i++) begin
          chain.window_i[a][k][i] = 0;
          chain.window_q[a][k][i] = 0;
        end
      end
  endfunction

  // one conditioned sample into the chain of its antenna; returns 1 with the
  // chain's output in out when the last stage produces one
  function automatic bit hb_feed(inout hb_chain_t chain, input int ant, input int value, output int out);
    int stages;
    int value_i;
    int value_q;
    int window[11];
    stages = mqr_dpi_fe_halfband_stages(chain.rate);
    value_i = sext(64'(value[15:0]), 16);
    value_q = sext(64'(value[31:16]), 16);
    out = 0;
    for (int k = 0; k < stages; k++) begin
      bit produce;
      for (int i = 10; i > 0; i--) begin
        chain.window_i[ant][k][i] = chain.window_i[ant][k][i-1];
        chain.window_q[ant][k][i] = chain.window_q[ant][k][i-1];
      end
      chain.window_i[ant][k][0] = value_i;
      chain.window_q[ant][k][0] = value_q;
      produce = chain.phase[ant][k];
      chain.phase[ant][k] = !chain.phase[ant][k];
      if (!produce) return 0;
      for (int i = 0; i < 11; i++) window[i] = chain.window_i[ant][k][i];
      value_i = mqr_dpi_fe_halfband(window);
      for (int i = 0; i < 11; i++) window[i] = chain.window_q[ant][k][i];
      value_q = mqr_dpi_fe_halfband(window);
    end
    out = {value_q[15:0], value_i[15:0]};
    return 1;
  endfunction

  // whole groups into the chain from chain.next until an output time leaves,
  // taking only groups that arrived by the cycle limit; returns 0 when they run out
  function automatic bit hb_next_output(inout hb_chain_t chain, input longint limit, output int out[`MQR_MAX_ANTENNAS],
                                        output int stamp);
    int c;
    c = chain.carrier;
    stamp = 0;
    for (int a = 0; a < `MQR_MAX_ANTENNAS; a++) out[a] = 0;
    if (chain.next < hb_groups[c] - HB_DEPTH + 1) return 0;
    while (chain.next < hb_groups[c] && hb_hist_cycle[c][chain.next%HB_DEPTH] <= limit) begin
      int slot;
      bit produced;
      slot = int'(chain.next % HB_DEPTH);
      produced = 0;
      for (int a = 0; a < NA; a++) produced = hb_feed(chain, a, hb_hist[c][a][slot], out[a]);
      chain.next++;
      if (produced) begin
        stamp = mqr_dpi_fe_time_add(hb_hist_stamp[c][slot], -mqr_dpi_fe_halfband_delay(chain.rate));
        return 1;
      end
    end
    return 0;
  endfunction

  // the newest group of a carrier with a stamp, or -1
  function automatic longint hb_find(input int c, input int stamp);
    for (longint g = hb_groups[c] - 1; g >= 0 && g > hb_groups[c] - HB_DEPTH; g--)
      if (hb_hist_stamp[c][g%HB_DEPTH] == stamp) return g;
    return -1;
  endfunction

  // the first group whose input handshake, or whose beat on fe, is at or after a cycle
  function automatic longint hb_first_after(input int c, input longint when, input bit on_fe);
    longint g;
    g = hb_groups[c];
    while (g > 0 && g > hb_groups[c] - HB_DEPTH + 1 &&
           (on_fe ? hb_hist_fe[c][(g-1)%HB_DEPTH] : hb_hist_cycle[c][(g-1)%HB_DEPTH]) >= when)
      g--;
    return g;
  endfunction

  // the drop of a sample is known one cycle after its handshake
  function automatic void fe_settle(input int lane);
    mon_fe_sample sample;
    int c;
    int value_i;
    int value_q;
    int search_i;
    int search_q;
    int acc_i;
    int acc_q;
    sample = fe_arrived[lane];
    c = lane / NA;
    sample.fill = fe_overflow[lane];
    acc_i = fe_acc_i[lane];
    acc_q = fe_acc_q[lane];
    value_i = mqr_dpi_fe_condition(sext(64'(sample.data[15:0]), 16), int'(sample.fill),
                                   sample.shift, sample.gain, acc_i, search_i);
    value_q = mqr_dpi_fe_condition(sext(64'(sample.data[31:16]), 16), int'(sample.fill),
                                   sample.shift, sample.gain, acc_q, search_q);
    fe_acc_i[lane] = acc_i;
    fe_acc_q[lane] = acc_q;
    sample.data = longint'({value_q[`MQR_COND_W-1:0], value_i[`MQR_COND_W-1:0]});
    sample.search = {search_q[15:0], search_i[15:0]};
    fe_expect[lane].push_back(sample);
    begin
      int slot;
      slot = int'(hb_lane_groups[lane] % HB_DEPTH);
      sample.group = hb_lane_groups[lane];
      hb_hist[c][lane%NA][slot] = sample.search;
      if (lane % NA == 0) begin
        hb_hist_stamp[c][slot] = sample.stamp;
        hb_hist_cycle[c][slot] = cycle_count;
        hb_hist_fe[c][slot] = HB_NOT_OUT;
      end
      hb_lane_groups[lane]++;
      if (lane % NA == NA - 1) hb_groups[c] = hb_lane_groups[lane];
    end
    fe_arrived[lane] = null;
  endfunction

  task automatic fe_check();
    mon_fe_sample sample;
    int lane;
    int c;
    lane = int'(fe_lane);
    c = lane / NA;
    if (lane >= LANES || !cfg_input_en[c]) return;
    transactions[U_FE]++;
    if (fe_group_next != 0) begin
      checks[U_FE]++;
      if (fe_group_carrier != c || lane % NA != fe_group_next)
        mismatch(U_FE, transactions[U_FE], "group order on fe",
                 $sformatf("carrier %0d antenna %0d", fe_group_carrier, fe_group_next),
                 $sformatf("carrier %0d antenna %0d", c, lane % NA));
    end
    fe_group_carrier = c;
    fe_group_next = (lane % NA + 1) % NA;
    if (fe_expect[lane].size() == 0) begin
      fail(U_FE, transactions[U_FE], $sformatf("fe beat of lane %0d with no input sample", lane));
      return;
    end
    sample = fe_expect[lane].pop_front();
    if (lane % NA == 0) hb_hist_fe[c][sample.group%HB_DEPTH] = cycle_count;
    `MON_CHECK(U_FE, transactions[U_FE], $sformatf("lane %0d fill", lane), sample.fill, fe_fill);
    `MON_CHECK(U_FE, transactions[U_FE], $sformatf("lane %0d data", lane),
               sample.data[`MQR_COND_SAMPLE_W-1:0], fe_data);
    `MON_CHECK(U_FE, transactions[U_FE], $sformatf("lane %0d time", lane), sample.stamp[`MQR_COUNT_W-1:0],
               fe_time);
  endtask

  // the chain after a flush: the carrier and group it restarted on, from the
  // stamp and data of its first output, then the flush that restarted it
  // the flush that restarted a chain of carrier c on group first, among the recent requests for it. The chain
  // restarts on the first group to leave the datapath after the clear: not one on fe before the request began,
  // and not one whose input handshake came after the clear
  function automatic longint hb_request_of(input int c, input longint first);
    for (longint r = hb_requests - 1; r >= 0 && r >= hb_requests - HB_REQUESTS; r--)
      if (hb_req_carrier[r%HB_REQUESTS] == c && first >= hb_first_after(c, hb_req_first[r%HB_REQUESTS], 1) &&
          first <= hb_first_after(c, hb_req_last[r%HB_REQUESTS] + HB_CLEAR + 1, 0))
        return r;
    return -1;
  endfunction

  // the chain after a flush: the carrier and group it restarted on, from the
  // stamp and data of its first output, then the flush that restarted it.
  // The first outputs after a flush are small, so the data alone may not tell
  // the carriers apart, and a carrier whose flush rule holds is preferred
  function automatic bit hb_resync(input int stamp, input int data);
    hb_chain_t chain;
    hb_chain_t candidate;
    int out[`MQR_MAX_ANTENNAS];
    int candidate_out[`MQR_MAX_ANTENNAS];
    int out_stamp;
    longint first;
    longint request_number;
    int agreeing;
    agreeing = 0;
    request_number = -1;
    checks[U_FE]++;
    for (int k = 0; k < NC && request_number < 0; k++) begin
      longint produced;
      candidate.carrier = (int'(cfg_search_carrier) + k) % NC;
      candidate.rate = int'(trk_rate[candidate.carrier*`MQR_BW_W+:`MQR_BW_W]);
      hb_clear(candidate);
      produced = hb_find(candidate.carrier, mqr_dpi_fe_time_add(stamp, mqr_dpi_fe_halfband_delay(candidate.rate)));
      if (produced < 0) continue;
      candidate.next = produced - ((1 << mqr_dpi_fe_halfband_stages(candidate.rate)) - 1);
      first = candidate.next;
      if (!hb_next_output(candidate, cycle_count, candidate_out, out_stamp) || out_stamp != stamp ||
          candidate_out[0] != data)
        continue;
      if (agreeing == 0 || hb_request_of(candidate.carrier, first) >= 0) begin
        chain = candidate;
        out = candidate_out;
        request_number = hb_request_of(candidate.carrier, first);
      end
      agreeing++;
    end
    if (agreeing == 0) begin
      mismatch(U_FE, transactions[U_FE], "srch output time after a flush", $sformatf(
               "the first output of a chain restarted on a group of carrier %0d, or of another carrier",
               int'(cfg_search_carrier)), $sformatf("stamp %0h data %0h", stamp, data));
      return 0;
    end
    first = chain.next - (1 << mqr_dpi_fe_halfband_stages(chain.rate));
    checks[U_FE]++;
    if (request_number < 0) begin
      longint r;
      r = hb_requests - 1;
      if (r < 0)
        mismatch(U_FE, transactions[U_FE], $sformatf("carrier %0d chain restarted on group %0d", chain.carrier,
                 first), "a flush request before it", "none");
      else
        mismatch(U_FE, transactions[U_FE], $sformatf(
                 "carrier %0d chain restarted after the last flush request, of cycles %0d to %0d", chain.carrier,
                 hb_req_first[r%HB_REQUESTS], hb_req_last[r%HB_REQUESTS]), $sformatf("group %0d to %0d",
                 hb_first_after(chain.carrier, hb_req_first[r%HB_REQUESTS], 1),
                 hb_first_after(chain.carrier, hb_req_last[r%HB_REQUESTS] + HB_CLEAR + 1, 0)),
                 $sformatf("group %0d", first));
    end
    hb = chain;
    hb_out = out;
    hb_out_stamp = stamp;
    hb_synced = 1;
    // later requests flush this chain
    hb_sync_requests = request_number >= 0 ? request_number + 1 : hb_requests;
    hb_resyncs++;
    return 1;
  endfunction

  task automatic srch_check();
    int ant;
    ant = int'(srch_ant);
    transactions[U_FE]++;
    if (ant == 0) begin
      hb_chain_t chain;
      int out[`MQR_MAX_ANTENNAS];
      int stamp;
      bit found;
      bit flushed;
      checks[U_FE]++;
      if (hb_synced && hb_out_next_ant < NA)
        mismatch(U_FE, transactions[U_FE], $sformatf("srch output time stamped %0h cut", hb_out_stamp),
                 $sformatf("%0d antennas", NA), $sformatf("%0d", hb_out_next_ant));
      found = 0;
      flushed = hb_requests > hb_sync_requests;
      if (hb_synced) begin
        // after a flush request only the groups taken before it, or the one being taken, may still leave
        chain = hb;
        if (hb_next_output(chain, flushed ? hb_req_first[hb_sync_requests%HB_REQUESTS] + HB_DATAPATH : cycle_count,
                           out, stamp))
          if (!flushed || (stamp == int'(srch_time) && out[0] == int'(srch_data))) begin
            found = 1;
            hb = chain;
            hb_out = out;
            hb_out_stamp = stamp;
            if (flushed) hb_in_flight++;
          end
      end
      if (!found) begin
        if (!hb_synced || flushed) begin
          if (!hb_resync(int'(srch_time), int'(srch_data))) begin
            hb_synced = 0;
            hb_out_next_ant = NA;
            return;
          end
        end else begin
          if (chain.next < hb_groups[chain.carrier] - HB_DEPTH + 1)
            fail(U_FE, transactions[U_FE], $sformatf("srch chain more than %0d groups behind the input, beyond the model's history",
                 HB_DEPTH));
          else fail(U_FE, transactions[U_FE], "srch beat of antenna 0 with no output time due");
          hb_out_next_ant = NA;
          return;
        end
      end
      hb_out_next_ant = 0;
    end
    if (!hb_synced) return;
    checks[U_FE]++;
    if (ant >= NA || ant != hb_out_next_ant) begin
      mismatch(U_FE, transactions[U_FE], "srch antenna", $sformatf("%0d", hb_out_next_ant), $sformatf("%0d", ant));
      return;
    end
    hb_out_next_ant++;
    `MON_CHECK(U_FE, transactions[U_FE], $sformatf("srch antenna %0d data", ant), hb_out[ant][31:0], srch_data);
    `MON_CHECK(U_FE, transactions[U_FE], $sformatf("srch antenna %0d time", ant), hb_out_stamp[`MQR_COUNT_W-1:0],
               srch_time);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        fe_arrived[l] = null;
        fe_expect[l].delete();
        fe_acc_i[l] = 0;
        fe_acc_q[l] = 0;
        fe_stamp[l] = 0;
      end
      for (int l = 0; l < LANES; l++) hb_lane_groups[l] = 0;
      for (int c = 0; c < NC; c++) hb_groups[c] = 0;
      hb_synced = 0;
      hb_out_next_ant = NA;
      hb_requests = 0;
      hb_sync_requests = 0;
      hb_req_open = 0;
      fe_group_next = 0;
      fe_group_carrier = 0;
      search_carrier_seen <= '0;
      search_rate_seen <= '0;
    end else if (enabled[U_FE]) begin
      for (int l = 0; l < LANES; l++) if (fe_arrived[l] != null) fe_settle(l);

      // a flush request: the search carrier's input enable low, or a change of its carrier or rate
      if (!cfg_input_en[int'(cfg_search_carrier)] || cfg_search_carrier != search_carrier_seen ||
          trk_rate[int'(cfg_search_carrier)*`MQR_BW_W+:`MQR_BW_W] != search_rate_seen) begin
        if (!hb_req_open) begin
          hb_req_first[hb_requests%HB_REQUESTS] = cycle_count;
          hb_requests++;
        end
        hb_req_open = 1;
        hb_req_last[(hb_requests-1)%HB_REQUESTS] = cycle_count;
        hb_req_carrier[(hb_requests-1)%HB_REQUESTS] = int'(cfg_search_carrier);
      end else begin
        hb_req_open = 0;
      end
      for (int c = 0; c < NC; c++) if (!cfg_input_en[c] && fe_group_carrier == c) fe_group_next = 0;
      for (int l = 0; l < LANES; l++)
        if (!cfg_input_en[l/NA]) begin
          fe_acc_i[l] = 0;
          fe_acc_q[l] = 0;
          fe_stamp[l] = 0;
          fe_expect[l].delete();
        end

      for (int l = 0; l < LANES; l++) begin
        if (s_axis_rx_tvalid[l] && s_axis_rx_tready[l]) begin
          mon_fe_sample sample;
          int c;
          sample = new;
          c = l / NA;
          sample.lane = l;
          sample.data = int'(s_axis_rx_tdata[l*`MQR_SAMPLE_W+:`MQR_SAMPLE_W]);
          sample.gain = int'(cfg_gain[c*`MQR_GAIN_W+:`MQR_GAIN_W]);
          sample.shift = int'(cfg_dc_shift[c*`MQR_SHIFT_W+:`MQR_SHIFT_W]);
          sample.stamp = fe_stamp[l];
          fe_stamp[l] = mqr_dpi_fe_time_add(fe_stamp[l], sample_period(
                                            int'(trk_rate[c*`MQR_BW_W+:`MQR_BW_W])));
          fe_arrived[l] = sample;
        end
      end

      if (fe_valid && fe_ready) fe_check();
      if (srch_valid) srch_check();
      search_carrier_seen <= cfg_search_carrier;
      search_rate_seen <= trk_rate[int'(cfg_search_carrier)*`MQR_BW_W+:`MQR_BW_W];
    end
  end

  // tracking: derotated fe samples against the td samples of each window

  localparam integer TRK_DEPTH = 1024;
  localparam integer TRK_FRAME = 307200;

  bit trk_receiving[NC];
  int unsigned trk_phase[NC];
  int unsigned trk_head_phase[NC];
  longint trk_value[LANES][TRK_DEPTH];
  int trk_stamp[LANES][TRK_DEPTH];
  int trk_count[LANES];
  int trk_pos[LANES];
  int trk_n[LANES];
  logic [`MQR_TAG_W-1:0] trk_last_tag[NC];
  int trk_last_start[NC];
  bit trk_last_valid[NC];

  // a {frame count, time in frame} stamp as a count of Ts
  function automatic longint stamp_ts(input int stamp);
    return longint'(stamp[28:19]) * TRK_FRAME + longint'(stamp[18:0]);
  endfunction

  // start of the useful part of a symbol in its subframe, in Ts
  function automatic int symbol_start(input int cpext, input int sym);
    int starts[14] = '{0, 2208, 4400, 6592, 8784, 10976, 13168, 15360, 17568, 19760, 21952, 24144,
                       26336, 28528};
    if (cpext != 0) return 2560 * sym + 512;
    return starts[sym % 14] + (sym == 0 || sym == 7 ? 160 : 144);
  endfunction

`include "mqr_trk_ref.svh"

  function automatic void trk_take_fe();
    int lane;
    int c;
    int slot;
    int step;
    lane = int'(fe_lane);
    c = lane / NA;
    if (lane >= LANES) return;
    if (!cfg_input_en[c]) begin
      trk_receiving[c] = 0;
      return;
    end
    if (lane % NA == 0) begin
      step = sample_period(int'(trk_rate[c*`MQR_BW_W+:`MQR_BW_W]));
      if (!trk_receiving[c]) begin
        trk_head_phase[c] = 0;
        trk_phase[c] = 0;
        trk_receiving[c] = cfg_rx_en[c];
        ref_store_index[c] = -1;
        ref_read_index[c] = -1;
        if (cfg_rx_en[c]) ref_start(c, int'(fe_time[18:0]));
      end else begin
        // the model's frequency word, and the old one on the head that closes a window
        trk_head_phase[c] = trk_phase[c];
        trk_phase[c] += ref_freq[c] * step;
        trk_receiving[c] = ref_head(c, int'(fe_time), step);
      end
    end
    slot = trk_count[lane] % TRK_DEPTH;
    trk_value[lane][slot] = mqr_dpi_trk_rotate(int'(trk_head_phase[c]), longint'(fe_data));
    if (trk_receiving[c]) begin
      ref_fill_beat(lane, fe_fill);
      ref_correlate_beat(lane, mqr_dpi_trk_corr_sample(trk_value[lane][slot]));
    end
    trk_stamp[lane][slot] = int'(fe_time);
    trk_count[lane]++;
  endfunction

  // the window is located by its first nonzero sample, because fill samples are zero
  task automatic trk_check_td();
    int lane;
    int c;
    int index;
    lane = int'(td_lane);
    c = tag_carrier(td_tag);
    if (td_eos || lane >= LANES || stale(c, tag_epoch(td_tag))) return;
    transactions[U_TRK]++;
    if (td_first) begin
      trk_pos[lane] = -1;
      trk_n[lane] = 0;
    end else begin
      trk_n[lane]++;
    end

    if (trk_pos[lane] < 0) begin
      int found;
      if (td_data == 0) return;
      found = -1;
      for (int back = 1; back <= TRK_DEPTH && back <= trk_count[lane] && found < 0; back++)
        if (trk_value[lane][(trk_count[lane] - back) % TRK_DEPTH] == longint'(td_data))
          found = trk_count[lane] - back;
      checks[U_TRK]++;
      if (found < 0) begin
        mismatch(U_TRK, transactions[U_TRK], $sformatf(
                 "lane %0d sf %0d sym %0d sample %0d among the derotated fe samples", lane,
                 tag_sf(td_tag), tag_sym(td_tag), trk_n[lane]), "a match", $sformatf("%0h", td_data));
        trk_pos[lane] = -2;
        return;
      end
      trk_pos[lane] = found - trk_n[lane];
      if (lane % NA == 0 && trk_pos[lane] >= 0 && trk_count[lane] - trk_pos[lane] <= TRK_DEPTH) begin
        int start;
        start = trk_stamp[lane][trk_pos[lane] % TRK_DEPTH];
        if (trk_last_valid[c] && tag_ctx(trk_last_tag[c]) == tag_ctx(td_tag) &&
            tag_sf(trk_last_tag[c]) == tag_sf(td_tag) &&
            tag_epoch(trk_last_tag[c]) == tag_epoch(td_tag)) begin
          int step;
          int expected;
          int distance;
          step = 2048 / (1 << (tag_nsize(td_tag) + 7));
          expected = symbol_start(tag_cpext(td_tag), tag_sym(td_tag)) -
              symbol_start(tag_cpext(td_tag), tag_sym(trk_last_tag[c])) +
              step * (sext(64'(`MQR_TAG_SLIP(td_tag)), `MQR_TAG_SLIP_W) -
                      sext(64'(`MQR_TAG_SLIP(trk_last_tag[c])), `MQR_TAG_SLIP_W));
          distance = int'((stamp_ts(start) - stamp_ts(trk_last_start[c]) + 64'd314572800) %
                          64'd314572800);
          `MON_CHECK(U_TRK, transactions[U_TRK], $sformatf(
                     "sf %0d sym %0d window start after sym %0d, in Ts", tag_sf(td_tag),
                     tag_sym(td_tag), tag_sym(trk_last_tag[c])), expected[31:0], distance[31:0]);
        end
        ref_check_window(c, td_tag, start);
        trk_last_tag[c] = td_tag;
        trk_last_start[c] = start;
        trk_last_valid[c] = 1;
      end
      return;
    end

    index = trk_pos[lane] + trk_n[lane];
    if (index >= trk_count[lane] || trk_count[lane] - index > TRK_DEPTH) begin
      fail(U_TRK, transactions[U_TRK], $sformatf(
           "lane %0d sym %0d sample %0d has no fe sample", lane, tag_sym(td_tag), trk_n[lane]));
      trk_pos[lane] = -2;
      return;
    end
    `MON_CHECK(U_TRK, transactions[U_TRK], $sformatf("lane %0d sf %0d sym %0d sample %0d", lane,
                                                     tag_sf(td_tag), tag_sym(td_tag), trk_n[lane]),
               trk_value[lane][index % TRK_DEPTH][`MQR_COND_SAMPLE_W-1:0], td_data);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NC; c++) begin
        trk_receiving[c] = 0;
        trk_phase[c] = 0;
        trk_last_valid[c] = 0;
      end
      for (int l = 0; l < LANES; l++) begin
        trk_count[l] = 0;
        trk_pos[l] = -1;
      end
    end else if (enabled[U_TRK]) begin
      for (int c = 0; c < NC; c++) if (carrier_clear[c]) trk_last_valid[c] = 0;
      for (int c = 0; c < NC; c++) if (!cfg_input_en[c]) trk_receiving[c] = 0;
      if (fe_valid && fe_ready) trk_take_fe();
      if (td_valid && td_ready) trk_check_td();
      for (int c = 0; c < NC; c++) begin
        if (crs_stat_valid[c]) ref_statistics(c);
        if (trk_receiving[c]) begin
          ref_compare(c);
        end else begin
          ref_expect[c].delete();
          ref_slips[c].delete();
          ref_shown_known[c] = 0;
        end
      end
    end
  end

  // fft: td symbol in, bins and exponent out

  mon_fft_symbol fft_pending[8][$];
  mon_token fft_tokens[NC][$];
  longint fft_words[8][$];
  bit fft_writing[8];
  logic [`MQR_TAG_W-1:0] fft_write_tag[8];
  int fft_write_occupancy[8];
  int fft_seq;

  longint fft_in[2048];
  int fft_out_re[2048];
  int fft_out_im[2048];
  bit fft_active;
  int fft_q;
  int fft_n;
  int fft_exp;
  logic [`MQR_TAG_W-1:0] fft_tag;
  bit fft_sat_model;
  int fft_sat_symbols;
  int fft_occupancy_symbols[12];

  task automatic fft_take_td();
    int lane;
    int carrier;
    lane = int'(td_lane);
    carrier = tag_carrier(td_tag);
    if (stale(carrier, tag_epoch(td_tag))) begin
      fft_writing[lane] = 0;
      return;
    end
    if (td_eos) begin
      mon_token token = new;
      token.tag = td_tag;
      token.seq = fft_seq++;
      fft_tokens[carrier].push_back(token);
      return;
    end
    if (td_first) begin
      int ctx_words[5];
      logic [159:0] wide;
      wide = 160'(ctx_of(carrier, tag_ctx(td_tag)));
      for (int w = 0; w < 5; w++) ctx_words[w] = int'(wide[32*w+:32]);
      fft_words[lane].delete();
      fft_writing[lane] = 1;
      fft_write_tag[lane] = td_tag;
      fft_write_occupancy[lane] = mqr_dpi_fft_occupancy(ctx_words, int'(cfg_tdd[carrier]),
                                                        tag_cpext(td_tag), tag_sf(td_tag),
                                                        tag_sym(td_tag));
    end
    if (!fft_writing[lane]) return;
    fft_words[lane].push_back(longint'(td_data));
    if (td_last) begin
      mon_fft_symbol symbol = new;
      symbol.tag = fft_write_tag[lane];
      symbol.seq = fft_seq++;
      symbol.occupancy = fft_write_occupancy[lane];
      symbol.words = fft_words[lane];
      fft_writing[lane] = 0;
      checks[U_FFT]++;
      if (fft_words[lane].size() != (1 << (tag_nsize(td_tag) + 7)))
        mismatch(U_FFT, transactions[U_FFT], $sformatf("lane %0d td symbol length", lane),
                 $sformatf("%0d", 1 << (tag_nsize(td_tag) + 7)),
                 $sformatf("%0d", fft_words[lane].size()));
      fft_pending[lane].push_back(symbol);
    end
  endtask

  task automatic fft_take_bin();
    int carrier;
    int lane;
    carrier = tag_carrier(bin_tag);
    lane = carrier * NA + tag_ant(bin_tag);
    if (bin_eos) begin
      mon_token token;
      bit found;
      transactions[U_FFT]++;
      found = 0;
      while (fft_tokens[carrier].size() > 0 && !found) begin
        token = fft_tokens[carrier].pop_front();
        if (same_symbol(token.tag, bin_tag)) found = 1;
        else if (!stale(carrier, tag_epoch(token.tag)))
          fail(U_FFT, transactions[U_FFT], $sformatf(
               "token of carrier %0d sf %0d never left the fft", carrier, tag_sf(token.tag)));
      end
      if (!found) begin
        fail(U_FFT, transactions[U_FFT], "token on bin with no matching token accepted on td");
        return;
      end
      `MON_CHECK(U_FFT, transactions[U_FFT], "token tag", tag_without_exp(token.tag), bin_tag);
      `MON_CHECK(U_FFT, transactions[U_FFT], "token flags first, last, index", 0,
                 {bin_first, bin_last, bin_index});
      for (int a = 0; a < NA; a++) begin
        for (int i = 0; i < fft_pending[carrier*NA+a].size(); i++) begin
          mon_fft_symbol pending;
          pending = fft_pending[carrier*NA+a][i];
          if (pending.seq < token.seq && !stale(carrier, tag_epoch(pending.tag)))
            fail(U_FFT, transactions[U_FFT], $sformatf(
                 "token of carrier %0d overtook sym %0d of antenna %0d", carrier,
                 tag_sym(pending.tag), a));
        end
      end
      return;
    end

    if (bin_first) begin
      mon_fft_symbol symbol;
      bit found;
      transactions[U_FFT]++;
      found = 0;
      while (fft_pending[lane].size() > 0 && !found) begin
        symbol = fft_pending[lane].pop_front();
        if (same_symbol(symbol.tag, bin_tag)) found = 1;
        else if (!stale(carrier, tag_epoch(symbol.tag)))
          fail(U_FFT, transactions[U_FFT],
               $sformatf("lane %0d sym %0d of sf %0d never left the fft", lane,
                         tag_sym(symbol.tag), tag_sf(symbol.tag)));
      end
      fft_active = found;
      if (!found) begin
        fail(U_FFT, transactions[U_FFT],
             $sformatf("bins of lane %0d sf %0d sym %0d with no matching td symbol", lane,
                       tag_sf(bin_tag), tag_sym(bin_tag)));
        return;
      end
      fft_n = symbol.words.size();
      for (int p = 0; p < 2048; p++) fft_in[p] = p < fft_n ? symbol.words[p] : 0;
      fft_exp = mqr_dpi_fft_sparse(tag_nsize(symbol.tag), symbol.occupancy, fft_in, fft_out_re,
                                   fft_out_im);
      fft_sat_model = mqr_dpi_fft_saturated() != 0;
      if (fft_sat_model) fft_sat_symbols++;
      fft_occupancy_symbols[symbol.occupancy]++;
      fft_tag = symbol.tag;
      fft_tag[`MQR_TAG_EXP_LSB+:`MQR_EXP_W] = fft_exp[`MQR_EXP_W-1:0];
      fft_q = 0;
    end

    if (!fft_active) begin
      if (!bin_first) fail(U_FFT, transactions[U_FFT], "bin outside a symbol");
      return;
    end
    begin
      int k;
      k = bit_reverse(fft_q, tag_nsize(fft_tag) + 7);
      `MON_CHECK(U_FFT, transactions[U_FFT], $sformatf("bin %0d index", fft_q), k, bin_index);
      `MON_CHECK(U_FFT, transactions[U_FFT], $sformatf("bin %0d data", k), {fft_out_re[k], fft_out_im[k]},
                 {bin_i(bin_data), bin_q(bin_data)});
      `MON_CHECK(U_FFT, transactions[U_FFT], $sformatf("bin %0d tag and exponent", k), fft_tag, bin_tag);
      `MON_CHECK(U_FFT, transactions[U_FFT], $sformatf("bin %0d first, last", k),
                 {fft_q == 0, fft_q == fft_n - 1}, {bin_first, bin_last});
      `MON_CHECK(U_FFT, transactions[U_FFT], $sformatf("bin %0d saturation pulse", k),
                 fft_q == fft_n - 1 && fft_sat_model, fft_sat[carrier]);
      fft_q++;
      if (fft_q == fft_n) fft_active = 0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < 8; l++) begin
        fft_pending[l].delete();
        fft_words[l].delete();
        fft_writing[l] = 0;
      end
      for (int c = 0; c < NC; c++) fft_tokens[c].delete();
      fft_active = 0;
      fft_seq = 0;
    end else if (enabled[U_FFT]) begin
      if (td_valid && td_ready) fft_take_td();
      if (bin_valid) fft_take_bin();
    end
  end

  // re buffer: bins in, crs and data res out

  mon_crs_beat rb_crs_expect[$];
  mon_crs_beat rb_crs_tail[8];
  mon_rb_symbol rb_symbols[NC][$];
  logic [`MQR_TAG_W-1:0] rb_bin_tag;
  bit rb_bin_open;

  function automatic mon_rb_symbol rb_find(input int carrier, input logic [`MQR_TAG_W-1:0] tag);
    for (int i = rb_symbols[carrier].size() - 1; i >= 0; i--)
      if (!rb_symbols[carrier][i].token && same_symbol(rb_symbols[carrier][i].tag, tag))
        return rb_symbols[carrier][i];
    return null;
  endfunction

  task automatic rb_take_bin();
    int carrier;
    int ant;
    int lane;
    logic [`MQR_CTX_FIELD_W-1:0] ctx;
    mon_rb_symbol symbol;
    int nsize;
    int nrb;
    int sc;
    int re;
    int im;
    int crs_re;
    int crs_im;
    int shift;
    int port;
    carrier = tag_carrier(bin_tag);
    ant = tag_ant(bin_tag);
    lane = carrier * NA + ant;
    if (stale(carrier, tag_epoch(bin_tag))) return;

    if (bin_eos) begin
      if (ant == 0) begin
        symbol = new;
        symbol.token = 1;
        symbol.tag = bin_tag;
        rb_symbols[carrier].push_back(symbol);
      end
      return;
    end

    ctx = ctx_of(carrier, tag_ctx(bin_tag));
    symbol = rb_find(carrier, bin_tag);
    if (bin_first) begin
      rb_crs_tail[lane] = null;
      if (symbol == null) begin
        symbol = new;
        symbol.token = 0;
        symbol.tag = tag_without_ant(bin_tag);
        symbol.ctx = ctx;
        symbol.cell_id = int'(cfg_cell_id[carrier*`MQR_CELL_ID_W+:`MQR_CELL_ID_W]);
        symbol.tdd = int'(cfg_tdd[carrier]);
        symbol.started = 0;
        symbol.written = 0;
        symbol.listed = 0;
        symbol.pos = 0;
        rb_symbols[carrier].push_back(symbol);
      end
      if (ant == 0) symbol.tag = tag_without_ant(bin_tag);
      symbol.started |= 1 << ant;
      symbol.exp[ant] = tag_exp(bin_tag);
    end
    if (symbol == null) return;

    nsize = tag_nsize(bin_tag);
    nrb = nrb_of(symbol.ctx);
    sc = mqr_dpi_rb_sc(nsize, nrb, int'(bin_index));
    if (sc >= 0) begin
      re = bin_i(bin_data);
      im = bin_q(bin_data);
      crs_re = re;
      crs_im = im;
      shift = mqr_dpi_rb_ramp_data(nsize, tag_adv(bin_tag), int'(bin_index), re, im);
      symbol.re[ant][sc] = re_pack(re, im);
      symbol.shift[ant][sc] = byte'(shift);
      port = mqr_dpi_crs_port(symbol.cell_id, int'(`MQR_CTX_PORTS(symbol.ctx)),
                              tag_cpext(bin_tag), tag_sf(bin_tag), tag_sym(bin_tag), sc);
      if (port >= 0) begin
        mon_crs_beat beat = new;
        mqr_dpi_rb_ramp_crs(nsize, tag_adv(bin_tag), int'(bin_index), crs_re, crs_im);
        beat.data = est_pack(crs_re, crs_im);
        beat.idx = sc / 6;
        beat.port = port;
        beat.tag = bin_tag;
        beat.last = 0;
        rb_crs_expect.push_back(beat);
        rb_crs_tail[lane] = beat;
      end
    end
    if (bin_last) begin
      if (rb_crs_tail[lane] != null) rb_crs_tail[lane].last = 1;
      rb_crs_tail[lane] = null;
      symbol.written |= 1 << ant;
    end
  endtask

  task automatic rb_check_crs();
    mon_crs_beat beat;
    int carrier;
    carrier = tag_carrier(crs_tag);
    if (stale(carrier, tag_epoch(crs_tag))) return;
    while (rb_crs_expect.size() > 0 &&
           stale(tag_carrier(rb_crs_expect[0].tag), tag_epoch(rb_crs_expect[0].tag)))
      void'(rb_crs_expect.pop_front());
    transactions[U_RB]++;
    if (rb_crs_expect.size() == 0) begin
      fail(U_RB, transactions[U_RB], "crs beat with no crs re expected");
      return;
    end
    beat = rb_crs_expect.pop_front();
    `MON_CHECK(U_RB, transactions[U_RB], $sformatf("crs sym %0d m %0d data", tag_sym(beat.tag), beat.idx),
               beat.data, crs_data);
    `MON_CHECK(U_RB, transactions[U_RB], "crs port, index, last", {beat.port, beat.idx, beat.last},
               {int'(crs_port), int'(crs_idx), crs_last});
    `MON_CHECK(U_RB, transactions[U_RB], "crs tag", beat.tag, crs_tag);
  endtask

  task automatic rb_list(input mon_rb_symbol symbol);
    int ctx_words[5];
    int nsc;
    logic [159:0] wide;
    wide = 160'(symbol.ctx);
    for (int w = 0; w < 5; w++) ctx_words[w] = int'(wide[32*w+:32]);
    nsc = 12 * nrb_of(symbol.ctx);
    symbol.sc_list.delete();
    for (int sc = 0; sc < nsc; sc++)
      if (mqr_dpi_rb_is_data(ctx_words, symbol.cell_id, tag_cpext(symbol.tag), symbol.tdd,
                             tag_sym(symbol.tag), sc) != 0)
        symbol.sc_list.push_back(sc);
    symbol.listed = 1;
    symbol.pos = 0;
  endtask

  task automatic rb_check_re(input int c);
    logic [`MQR_TAG_W-1:0] tag;
    mon_rb_symbol symbol;
    int all;
    tag = re_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
    if (stale(c, tag_epoch(tag))) return;
    all = (1 << NA) - 1;
    transactions[U_RB]++;

    // drop stale and empty symbols at the head
    while (rb_symbols[c].size() > 0) begin
      symbol = rb_symbols[c][0];
      if (!symbol.token && stale(c, tag_epoch(symbol.tag))) begin
        void'(rb_symbols[c].pop_front());
        continue;
      end
      if (symbol.token || symbol.written != all) break;
      if (!symbol.listed) rb_list(symbol);
      if (symbol.sc_list.size() > 0) break;
      void'(rb_symbols[c].pop_front());
    end
    if (rb_symbols[c].size() == 0) begin
      fail(U_RB, transactions[U_RB], $sformatf("re beat of sf %0d sym %0d with nothing expected",
                                               tag_sf(tag), tag_sym(tag)));
      return;
    end
    symbol = rb_symbols[c][0];

    if (re_eos[c]) begin
      if (!symbol.token) begin
        fail(U_RB, transactions[U_RB], $sformatf(
             "token on re ahead of sf %0d sym %0d", tag_sf(symbol.tag), tag_sym(symbol.tag)));
        return;
      end
      `MON_CHECK(U_RB, transactions[U_RB], "token tag", symbol.tag, tag);
      `MON_CHECK(U_RB, transactions[U_RB], "token fields", 0,
                 {re_sc[c*`MQR_SC_W+:`MQR_SC_W], re_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W], re_last[c]});
      void'(rb_symbols[c].pop_front());
      return;
    end
    if (symbol.token) begin
      fail(U_RB, transactions[U_RB], $sformatf("data re of sf %0d sym %0d after the token",
                                               tag_sf(tag), tag_sym(tag)));
      return;
    end
    if (symbol.written != all) begin
      fail(U_RB, transactions[U_RB], $sformatf(
           "sf %0d sym %0d read before every antenna was written", tag_sf(symbol.tag),
           tag_sym(symbol.tag)));
      return;
    end

    begin
      int sc;
      int total;
      logic [`MQR_MAX_PORTS*`MQR_EST_SLOT_W-1:0] slots;
      sc = symbol.sc_list[symbol.pos];
      total = symbol.sc_list.size();
      `MON_CHECK(U_RB, transactions[U_RB], "tag", symbol.tag, tag);
      `MON_CHECK(U_RB, transactions[U_RB], $sformatf("sym %0d sc", tag_sym(symbol.tag)), sc,
                 re_sc[c*`MQR_SC_W+:`MQR_SC_W]);
      for (int a = 0; a < NA; a++) begin
        int exp;
        exp = symbol.exp[a] - `MQR_FFT_BIN_FRAC + int'(symbol.shift[a][sc]);
        `MON_CHECK(U_RB, transactions[U_RB], $sformatf("sym %0d sc %0d antenna %0d data",
                                                       tag_sym(symbol.tag), sc, a),
                   symbol.re[a][sc], re_data[(c*NA+a)*`MQR_RE_W+:`MQR_RE_W]);
        `MON_CHECK(U_RB, transactions[U_RB], $sformatf("sym %0d sc %0d antenna %0d exponent",
                                                       tag_sym(symbol.tag), sc, a),
                   exp[`MQR_EXP_W-1:0], re_exp[(c*NA+a)*`MQR_EXP_W+:`MQR_EXP_W]);
      end
      `MON_CHECK(U_RB, transactions[U_RB], "left, last", {total - symbol.pos - 1, symbol.pos == total - 1},
                 {int'(re_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]), re_last[c]});
      slots = '0;
      for (int p = 0; p < ports_of(symbol.ctx); p++)
        slots[p*`MQR_EST_SLOT_W+:`MQR_EST_SLOT_W] =
            mqr_dpi_est_slot(p, tag_ctx(symbol.tag), tag_cpext(symbol.tag), tag_sym(symbol.tag));
      `MON_CHECK(U_RB, transactions[U_RB], "est_slot", slots,
                 re_est_slot[c*`MQR_MAX_PORTS*`MQR_EST_SLOT_W+:`MQR_MAX_PORTS*`MQR_EST_SLOT_W]);
      symbol.pos++;
      if (symbol.pos == total) void'(rb_symbols[c].pop_front());
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_crs_expect.delete();
      for (int l = 0; l < 8; l++) rb_crs_tail[l] = null;
      for (int c = 0; c < NC; c++) rb_symbols[c].delete();
    end else if (enabled[U_RB]) begin
      for (int c = 0; c < NC; c++) if (carrier_clear[c]) rb_symbols[c].delete();
      if (bin_valid) rb_take_bin();
      if (crs_valid) rb_check_crs();
      for (int c = 0; c < NC; c++) if (re_valid[c] && re_ready[c]) rb_check_re(c);
    end
  end

  // crs estimator: crs res in, estimates, noise, statistics and power out

  mon_crs_symbol crs_symbols[NC][$];
  logic [NA*`MQR_EST_RE_W-1:0] est_model[NC][4][4][200];
  logic [NA*`MQR_EXP_W-1:0] est_model_exp[NC][4][4];
  logic [`MQR_NOISE_W-1:0] est_model_noise[NC][4][4];
  bit est_model_valid[NC][4][4];
  // the CRS symbol whose estimates the model of a slot holds, and the model it replaced,
  // which the last REs of the subframe before may still name; -1 for none
  int est_model_owner[NC][4][4];
  logic [NA*`MQR_EST_RE_W-1:0] est_prev[NC][4][4][200];
  logic [NA*`MQR_EXP_W-1:0] est_prev_exp[NC][4][4];
  logic [`MQR_NOISE_W-1:0] est_prev_noise[NC][4][4];
  int est_prev_owner[NC][4][4];

  logic [NA*`MQR_EST_RE_W-1:0] est_seen[NC][4][4][200];
  logic [NA*`MQR_EXP_W-1:0] est_seen_exp[NC][4][4];
  logic [`MQR_NOISE_W-1:0] est_seen_noise[NC][4][4];
  bit est_seen_valid[NC][4][4][200];

  // estimate read port: est_rd_data, est_rd_exp and est_rd_noise are valid
  // EST_RD_LATENCY cycles after est_rd_en (doc/streams.rst); the strobe and
  // the address are delayed by as many stages before the read is checked
  localparam integer EST_RD_LATENCY = 3;
  logic [NC-1:0] est_rd_pending[EST_RD_LATENCY];
  logic [EST_ADDR_W-1:0] est_rd_addr_q[EST_RD_LATENCY][NC];

  function automatic int crs_key(input int epoch, input int ctx, input int sf, input int sym);
    return (epoch << 12) | (ctx << 8) | (sf << 4) | sym;
  endfunction

  function automatic string crs_name(input int key);
    if (key < 0) return "none";
    return $sformatf("epoch %0d ctx %0d sf %0d sym %0d", (key >> 12) & 1, (key >> 8) & 3, (key >> 4) & 15, key & 15);
  endfunction

  function automatic void est_forget(input int c);
    for (int p = 0; p < 4; p++)
      for (int s = 0; s < 4; s++) begin
        est_model_valid[c][p][s] = 0;
        est_model_owner[c][p][s] = -1;
        est_prev_owner[c][p][s] = -1;
        for (int m = 0; m < 200; m++) est_seen_valid[c][p][s][m] = 0;
      end
  endfunction

  task automatic crs_take();
    int carrier;
    int ant;
    int nrb;
    int h_re;
    int h_im;
    int m;
    int port;
    int group;
    logic [`MQR_CTX_FIELD_W-1:0] ctx;
    mon_crs_symbol symbol;
    carrier = tag_carrier(crs_tag);
    if (stale(carrier, tag_epoch(crs_tag))) return;
    ant = tag_ant(crs_tag);
    ctx = ctx_of(carrier, tag_ctx(crs_tag));
    nrb = nrb_of(ctx);
    m = int'(crs_idx);
    port = int'(crs_port);
    group = port >= 2 ? 1 : 0;

    symbol = null;
    if (crs_symbols[carrier].size() > 0) begin
      mon_crs_symbol last_symbol = crs_symbols[carrier][crs_symbols[carrier].size()-1];
      if (same_symbol(last_symbol.tag, crs_tag)) symbol = last_symbol;
    end
    if (symbol == null) begin
      int slot;
      symbol = new;
      symbol.tag = tag_without_ant(crs_tag);
      symbol.group = group;
      symbol.nrb = nrb;
      symbol.ports_code = int'(`MQR_CTX_PORTS(ctx));
      for (int a = 0; a < `MQR_MAX_ANTENNAS; a++) begin
        symbol.exp[a] = 0;
        for (int p = 0; p < 4; p++)
          for (int i = 0; i < 200; i++) begin
            symbol.h_re[a][p][i] = 0;
            symbol.h_im[a][p][i] = 0;
          end
      end
      crs_symbols[carrier].push_back(symbol);
      slot = mqr_dpi_est_slot(2 * group, tag_ctx(crs_tag), tag_cpext(crs_tag), tag_sym(crs_tag));
      for (int p = 2 * group; p < 2 * group + 2; p++) est_model_valid[carrier][p][slot] = 0;
    end
    if (ant == 0) symbol.tag = tag_without_ant(crs_tag);
    // the estimate word carries the six fraction bits of the CRS RE in its exponent
    symbol.exp[ant] = tag_exp(crs_tag) - `MQR_FFT_BIN_FRAC;
    mqr_dpi_crs_ls(int'(cfg_cell_id[carrier*`MQR_CELL_ID_W+:`MQR_CELL_ID_W]), tag_cpext(crs_tag),
                   tag_sf(crs_tag), tag_sym(crs_tag), nrb, m, est_i(crs_data), est_q(crs_data),
                   h_re, h_im);
    if (m < 200 && port < 4) begin
      symbol.h_re[ant][port][m] = h_re;
      symbol.h_im[ant][port][m] = h_im;
    end
  endtask

  task automatic crs_done(input int c);
    mon_crs_symbol symbol;
    int slot;
    int noise;
    int freq_re;
    int freq_im;
    int time_re;
    int time_im;
    int rsrp;
    int rssi;
    logic [`MQR_EXP_W*NA-1:0] exps;
    transactions[U_CRS]++;
    while (crs_symbols[c].size() > 0 && stale(c, tag_epoch(crs_symbols[c][0].tag)))
      void'(crs_symbols[c].pop_front());
    if (crs_symbols[c].size() == 0) begin
      fail(U_CRS, transactions[U_CRS], $sformatf("est_done of sym %0d with no crs res seen",
                                                 int'(est_done_sym[c*`MQR_SYM_W+:`MQR_SYM_W])));
      return;
    end
    symbol = crs_symbols[c].pop_front();
    slot = mqr_dpi_est_slot(2 * symbol.group, tag_ctx(symbol.tag), tag_cpext(symbol.tag),
                            tag_sym(symbol.tag));
    `MON_CHECK(U_CRS, transactions[U_CRS], "est_done sym, ctx, slot",
               {tag_sym(symbol.tag), tag_ctx(symbol.tag), slot},
               {int'(est_done_sym[c*`MQR_SYM_W+:`MQR_SYM_W]),
                int'(est_done_ctx[c*`MQR_CTX_W+:`MQR_CTX_W]),
                int'(est_done_slot[c*`MQR_EST_SLOT_W+:`MQR_EST_SLOT_W])});

    for (int a = 0; a < NA; a++)
      for (int p = 2 * symbol.group; p < 2 * symbol.group + 2; p++)
        for (int m = 0; m < 2 * symbol.nrb; m++)
          mqr_dpi_crs_put(c, a, p, m, symbol.h_re[a][p][m], symbol.h_im[a][p][m], symbol.exp[a]);
    mqr_dpi_crs_done(c, NA, symbol.nrb, symbol.ports_code, symbol.group, tag_sf(symbol.tag),
                     tag_ctx(symbol.tag), noise, freq_re, freq_im, time_re, time_im, rsrp, rssi);

    for (int a = 0; a < NA; a++) exps[a*`MQR_EXP_W+:`MQR_EXP_W] = symbol.exp[a][`MQR_EXP_W-1:0];
    if (est_dump_file != 0)
      for (int a = 0; a < NA; a++)
        for (int p = 2 * symbol.group; p < 2 * symbol.group + 2; p++) begin
          $fwrite(est_dump_file, "%0d %0d %0d %0d %0d %0d %0d", c, tag_sf(symbol.tag), tag_sym(symbol.tag), a, p,
                  symbol.exp[a], noise);
          for (int m = 0; m < 2 * symbol.nrb; m++)
            $fwrite(est_dump_file, " %0d %0d", symbol.h_re[a][p][m], symbol.h_im[a][p][m]);
          $fwrite(est_dump_file, "\n");
        end
    for (int p = 2 * symbol.group; p < 2 * symbol.group + 2; p++) begin
      if (est_model_owner[c][p][slot] >= 0) begin
        for (int m = 0; m < 200; m++) est_prev[c][p][slot][m] = est_model[c][p][slot][m];
        est_prev_exp[c][p][slot] = est_model_exp[c][p][slot];
        est_prev_noise[c][p][slot] = est_model_noise[c][p][slot];
      end
      est_prev_owner[c][p][slot] = est_model_owner[c][p][slot];
      est_model_owner[c][p][slot] = crs_key(tag_epoch(symbol.tag), tag_ctx(symbol.tag), tag_sf(symbol.tag),
                                            tag_sym(symbol.tag));
      for (int m = 0; m < 2 * symbol.nrb; m++)
        for (int a = 0; a < NA; a++)
          est_model[c][p][slot][m][a*`MQR_EST_RE_W+:`MQR_EST_RE_W] =
              est_pack(symbol.h_re[a][p][m], symbol.h_im[a][p][m]);
      est_model_exp[c][p][slot] = exps;
      est_model_noise[c][p][slot] = noise[`MQR_NOISE_W-1:0];
      est_model_valid[c][p][slot] = 1;
    end

    if (symbol.group == 0) begin
      `MON_CHECK(U_CRS, transactions[U_CRS], "crs_stat_valid, crs_meas_valid", 2'b11,
                 {crs_stat_valid[c], crs_meas_valid[c]});
      `MON_CHECK(U_CRS, transactions[U_CRS], "crs_stat_tag", symbol.tag,
                 crs_stat_tag[c*`MQR_TAG_W+:`MQR_TAG_W]);
      `MON_CHECK(U_CRS, transactions[U_CRS], "crs_stat_freq", {freq_im[19:0], freq_re[19:0]},
                 crs_stat_freq[c*40+:40]);
      `MON_CHECK(U_CRS, transactions[U_CRS], "crs_stat_time", {time_im[19:0], time_re[19:0]},
                 crs_stat_time[c*40+:40]);
      `MON_CHECK(U_CRS, transactions[U_CRS], "crs_meas_rsrp", rsrp[31:0], crs_meas_rsrp[c*32+:32]);
      `MON_CHECK(U_CRS, transactions[U_CRS], "crs_meas_rssi", rssi[31:0], crs_meas_rssi[c*32+:32]);
    end
  endtask

  task automatic crs_check_read(input int c);
    int port;
    int slot;
    int m;
    logic [EST_ADDR_W-1:0] addr;
    addr = est_rd_addr_q[EST_RD_LATENCY-1][c];
    port = int'(addr[EST_ADDR_W-1-:`MQR_PORT_W]);
    slot = int'(addr[`MQR_CRS_IDX_W+:`MQR_EST_SLOT_W]);
    m = int'(addr[`MQR_CRS_IDX_W-1:0]);
    if (m >= 200) return;

    est_seen[c][port][slot][m] = est_rd_data[c*NA*`MQR_EST_RE_W+:NA*`MQR_EST_RE_W];
    est_seen_exp[c][port][slot] = est_rd_exp[c*NA*`MQR_EXP_W+:NA*`MQR_EXP_W];
    est_seen_noise[c][port][slot] = est_rd_noise[c*`MQR_NOISE_W+:`MQR_NOISE_W];
    est_seen_valid[c][port][slot][m] = 1;

    if (!enabled[U_CRS] || !est_model_valid[c][port][slot]) return;
    transactions[U_CRS]++;
    `MON_CHECK(U_CRS, transactions[U_CRS], $sformatf("estimate port %0d slot %0d m %0d", port, slot, m),
               est_model[c][port][slot][m], est_rd_data[c*NA*`MQR_EST_RE_W+:NA*`MQR_EST_RE_W]);
    `MON_CHECK(U_CRS, transactions[U_CRS], $sformatf("estimate exponent port %0d slot %0d", port, slot),
               est_model_exp[c][port][slot], est_rd_exp[c*NA*`MQR_EXP_W+:NA*`MQR_EXP_W]);
    `MON_CHECK(U_CRS, transactions[U_CRS], $sformatf("noise port %0d slot %0d", port, slot),
               est_model_noise[c][port][slot], est_rd_noise[c*`MQR_NOISE_W+:`MQR_NOISE_W]);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < EST_RD_LATENCY; k++) est_rd_pending[k] <= '0;
      for (int c = 0; c < NC; c++) begin
        crs_symbols[c].delete();
        mqr_dpi_crs_clear(c);
        est_forget(c);
      end
    end else begin
      for (int c = 0; c < NC; c++)
        if (carrier_clear[c]) begin
          mqr_dpi_crs_clear(c);
          est_forget(c);
        end
      for (int c = 0; c < NC; c++) if (est_rd_pending[EST_RD_LATENCY-1][c]) crs_check_read(c);
      if (enabled[U_CRS]) begin
        if (crs_valid) crs_take();
        for (int c = 0; c < NC; c++) begin
          if (est_done[c]) crs_done(c);
          else if (crs_stat_valid[c] || crs_meas_valid[c])
            fail(U_CRS, transactions[U_CRS], "crs_stat_valid or crs_meas_valid without est_done");
        end
      end
      est_rd_pending[0] <= est_rd_en;
      for (int c = 0; c < NC; c++) est_rd_addr_q[0][c] <= est_rd_addr[c*EST_ADDR_W+:EST_ADDR_W];
      for (int k = 1; k < EST_RD_LATENCY; k++) begin
        est_rd_pending[k] <= est_rd_pending[k-1];
        est_rd_addr_q[k] <= est_rd_addr_q[k-1];
      end
    end
  end

  // interpolator: re beats and the estimates read, channel out

  mon_re_beat ip_pending[NC][$];


  task automatic ip_take_re(input int c);
    mon_re_beat beat;
    logic [`MQR_TAG_W-1:0] tag;
    tag = re_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
    if (stale(c, tag_epoch(tag))) return;
    beat = new;
    beat.data = '0;
    beat.exp = '0;
    beat.data[NA*`MQR_RE_W-1:0] = re_data[c*NA*`MQR_RE_W+:NA*`MQR_RE_W];
    beat.exp[NA*`MQR_EXP_W-1:0] = re_exp[c*NA*`MQR_EXP_W+:NA*`MQR_EXP_W];
    beat.sc = int'(re_sc[c*`MQR_SC_W+:`MQR_SC_W]);
    beat.tag = tag;
    beat.last = re_last[c];
    beat.eos = re_eos[c];
    beat.left = int'(re_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]);
    beat.est_slot = re_est_slot[c*`MQR_MAX_PORTS*`MQR_EST_SLOT_W+:`MQR_MAX_PORTS*`MQR_EST_SLOT_W];
    ip_pending[c].push_back(beat);
  endtask

  task automatic ip_check_ch(input int c);
    mon_re_beat beat;
    logic [`MQR_TAG_W-1:0] tag;
    logic [`MQR_CTX_FIELD_W-1:0] ctx;
    int ports;
    int exp[32];
    int h0_re[32];
    int h0_im[32];
    int h1_re[32];
    int h1_im[32];
    int out_re[16];
    int out_im[16];
    int out_exp[4];
    int cell_id;
    int nsym;
    int noise_slot;
    logic [`MQR_NOISE_W-1:0] noise_expected;
    bit missing;
    tag = ch_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
    if (stale(c, tag_epoch(tag))) return;
    while (ip_pending[c].size() > 0 && stale(c, tag_epoch(ip_pending[c][0].tag)))
      void'(ip_pending[c].pop_front());
    transactions[U_IP]++;
    if (ip_pending[c].size() == 0) begin
      fail(U_IP, transactions[U_IP], "ch beat with no re beat accepted");
      return;
    end
    beat = ip_pending[c].pop_front();
    `MON_CHECK(U_IP, transactions[U_IP], "tag", beat.tag, tag);
    `MON_CHECK(U_IP, transactions[U_IP], "eos", beat.eos, ch_eos[c]);
    if (beat.eos) return;
    `MON_CHECK(U_IP, transactions[U_IP], "sc, last, left", {beat.sc, beat.last, beat.left},
               {int'(ch_sc[c*`MQR_SC_W+:`MQR_SC_W]), ch_last[c],
                int'(ch_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W])});
    `MON_CHECK(U_IP, transactions[U_IP], "y", beat.data[NA*`MQR_RE_W-1:0],
               ch_y[c*NA*`MQR_RE_W+:NA*`MQR_RE_W]);
    `MON_CHECK(U_IP, transactions[U_IP], "y exponent", beat.exp[NA*`MQR_EXP_W-1:0],
               ch_y_exp[c*NA*`MQR_EXP_W+:NA*`MQR_EXP_W]);

    ctx = ctx_of(c, tag_ctx(beat.tag));
    ports = ports_of(ctx);
    nsym = int'(`MQR_CTX_NSYM(ctx));
    cell_id = int'(cfg_cell_id[c*`MQR_CELL_ID_W+:`MQR_CELL_ID_W]);
    missing = 0;
    noise_slot = 0;
    noise_expected = '0;
    for (int i = 0; i < 32; i++) begin
      exp[i] = 0;
      h0_re[i] = 0;
      h0_im[i] = 0;
      h1_re[i] = 0;
      h1_im[i] = 0;
    end

    // taps of each port by the time rule, and the bracket of each tap from its own crs symbol
    for (int p = 0; p < ports; p++) begin
      int taps;
      int tap_sym;
      int tap_slot;
      int b0;
      int b1;
      taps = mqr_dpi_interp_taps(p / 2, tag_cpext(beat.tag), nsym, tag_ctx(beat.tag), tag_sym(beat.tag),
                                 tap_sym, tap_slot, b0, b1);
      if (p == 0) noise_slot = tap_slot & 'hFF;
      for (int t = 0; t < taps; t++) begin
        int slot;
        int m;
        int named;
        logic [NA*`MQR_EST_RE_W-1:0] lower_all;
        logic [NA*`MQR_EST_RE_W-1:0] upper_all;
        logic [NA*`MQR_EXP_W-1:0] exp_all;
        slot = (tap_slot >> (8 * t)) & 'hFF;
        m = mqr_dpi_interp_m(p, cell_id, tag_cpext(beat.tag), (tap_sym >> (8 * t)) & 'hFF,
                             int'(`MQR_CTX_BW(ctx)), beat.sc);
        named = crs_key(tag_epoch(beat.tag), tag_ctx(beat.tag), tag_sf(beat.tag), (tap_sym >> (8 * t)) & 'hFF);
        if (m < 0 || m + 1 >= 200 || !est_seen_valid[c][p][slot][m] ||
            !est_seen_valid[c][p][slot][m+1]) begin
          missing = 1;
          fail(U_IP, transactions[U_IP], $sformatf(
               "sym %0d sc %0d port %0d tap %0d slot %0d: estimates m %0d and %0d were never read",
               tag_sym(beat.tag), beat.sc, p, t, slot, m, m + 1));
          continue;
        end
        lower_all = est_seen[c][p][slot][m];
        upper_all = est_seen[c][p][slot][m+1];
        exp_all = est_seen_exp[c][p][slot];
        // the channel is expected from the estimates of the CRS symbol that the tap names,
        // which the slot may no longer hold when the RE leaves
        if (enabled[U_CRS]) begin
          if (est_model_owner[c][p][slot] == named) begin
            lower_all = est_model[c][p][slot][m];
            upper_all = est_model[c][p][slot][m+1];
            exp_all = est_model_exp[c][p][slot];
            if (p == 0 && t == 0) noise_expected = est_model_noise[c][p][slot];
          end else if (est_prev_owner[c][p][slot] == named) begin
            lower_all = est_prev[c][p][slot][m];
            upper_all = est_prev[c][p][slot][m+1];
            exp_all = est_prev_exp[c][p][slot];
            if (p == 0 && t == 0) noise_expected = est_prev_noise[c][p][slot];
          end else begin
            missing = 1;
            fail(U_IP, transactions[U_IP], $sformatf(
                 "sym %0d sc %0d port %0d tap %0d slot %0d: the model holds no estimates of %s (slot holds %s, before it %s)",
                 tag_sym(beat.tag), beat.sc, p, t, slot, crs_name(named), crs_name(est_model_owner[c][p][slot]),
                 crs_name(est_prev_owner[c][p][slot])));
            continue;
          end
          `MON_CHECK(U_IP, transactions[U_IP], $sformatf(
                     "sym %0d sc %0d port %0d tap %0d slot %0d: estimate m %0d of %s as read",
                     tag_sym(beat.tag), beat.sc, p, t, slot, m, crs_name(named)), lower_all,
                     est_seen[c][p][slot][m]);
          `MON_CHECK(U_IP, transactions[U_IP], $sformatf(
                     "sym %0d sc %0d port %0d tap %0d slot %0d: estimate m %0d of %s as read",
                     tag_sym(beat.tag), beat.sc, p, t, slot, m + 1, crs_name(named)), upper_all,
                     est_seen[c][p][slot][m+1]);
          `MON_CHECK(U_IP, transactions[U_IP], $sformatf(
                     "sym %0d sc %0d port %0d tap %0d slot %0d: estimate exponents of %s as read",
                     tag_sym(beat.tag), beat.sc, p, t, slot, crs_name(named)), exp_all, est_seen_exp[c][p][slot]);
        end else if (p == 0 && t == 0) begin
          noise_expected = est_seen_noise[c][0][noise_slot];
        end
        for (int a = 0; a < NA; a++) begin
          logic [`MQR_EST_RE_W-1:0] lower;
          logic [`MQR_EST_RE_W-1:0] upper;
          int i;
          i = a * 8 + p * 2 + t;
          lower = lower_all[a*`MQR_EST_RE_W+:`MQR_EST_RE_W];
          upper = upper_all[a*`MQR_EST_RE_W+:`MQR_EST_RE_W];
          exp[i] = sext(64'(exp_all[a*`MQR_EXP_W+:`MQR_EXP_W]), `MQR_EXP_W);
          h0_re[i] = est_i(lower);
          h0_im[i] = est_q(lower);
          h1_re[i] = est_i(upper);
          h1_im[i] = est_q(upper);
        end
      end
    end
    if (missing) return;

    mqr_dpi_interp(NA, beat.sc, tag_sym(beat.tag), tag_cpext(beat.tag), cell_id,
                   int'(`MQR_CTX_BW(ctx)), nsym, tag_ctx(beat.tag), int'(`MQR_CTX_PORTS(ctx)),
                   int'(`MQR_CTX_SCHEME(ctx)), int'(`MQR_CTX_PA(ctx)), int'(`MQR_CTX_PB(ctx)), exp, h0_re,
                   h0_im, h1_re, h1_im, out_re, out_im, out_exp);
    if (debug)
      for (int a = 0; a < NA; a++)
        for (int p = 0; p < ports; p++)
          for (int t = 0; t < 2; t++)
            $display("%0t interp txn %0d sym %0d sc %0d antenna %0d port %0d tap %0d: estimates (%0d, %0d) and (%0d, %0d), exponent %0d",
                     $time, transactions[U_IP], tag_sym(beat.tag), beat.sc, a, p, t, h0_re[a*8+p*2+t],
                     h0_im[a*8+p*2+t], h1_re[a*8+p*2+t], h1_im[a*8+p*2+t], exp[a*8+p*2+t]);
    for (int a = 0; a < NA; a++) begin
      `MON_CHECK(U_IP, transactions[U_IP], $sformatf("sc %0d antenna %0d h exponent", beat.sc, a),
                 out_exp[a][`MQR_EXP_W-1:0], ch_h_exp[(c*NA+a)*`MQR_EXP_W+:`MQR_EXP_W]);
      for (int p = 0; p < `MQR_MAX_PORTS; p++)
        `MON_CHECK(U_IP, transactions[U_IP], $sformatf("sc %0d antenna %0d port %0d h", beat.sc, a, p),
                   re_pack(out_re[a*4+p], out_im[a*4+p]),
                   ch_h[((c*NA+a)*`MQR_MAX_PORTS+p)*`MQR_RE_W+:`MQR_RE_W]);
    end
    `MON_CHECK(U_IP, transactions[U_IP], "noise", noise_expected, ch_noise[c*`MQR_NOISE_W+:`MQR_NOISE_W]);
      if (ip_accuracy_on) begin
      ip_accuracy_t record;
      record.c = c;
      record.sf = tag_sf(beat.tag);
      record.sym = tag_sym(beat.tag);
      record.sc = beat.sc;
      mqr_dpi_interp_recent(NA, beat.sc, tag_sym(beat.tag), tag_cpext(beat.tag), cell_id,
                            int'(`MQR_CTX_BW(ctx)), nsym, tag_ctx(beat.tag), int'(`MQR_CTX_PORTS(ctx)),
                            int'(`MQR_CTX_SCHEME(ctx)), int'(`MQR_CTX_PA(ctx)), int'(`MQR_CTX_PB(ctx)), exp,
                            h0_re, h0_im, h1_re, h1_im, record.recent_re, record.recent_im, record.recent_exp);
      for (int p = 0; p < 4; p++) begin
        int tap_sym;
        int tap_slot;
        int b0;
        int b1;
        int taps;
        taps = mqr_dpi_interp_taps(p / 2, tag_cpext(beat.tag), nsym, tag_ctx(beat.tag), tag_sym(beat.tag),
                                   tap_sym, tap_slot, b0, b1);
        record.kind[p] = taps == 1 ? 0 : b1 < (1 << 24) ? 1 : 2;
      end
      for (int a = 0; a < 4; a++) begin
        record.got_exp[a] = a < NA ? sext(64'(ch_h_exp[(c*NA+a)*`MQR_EXP_W+:`MQR_EXP_W]), `MQR_EXP_W) : 0;
        for (int p = 0; p < 4; p++) begin
          logic [`MQR_RE_W-1:0] h;
          h = a < NA ? ch_h[((c*NA+a)*`MQR_MAX_PORTS+p)*`MQR_RE_W+:`MQR_RE_W] : '0;
          record.got_re[a*4+p] = re_i(h);
          record.got_im[a*4+p] = re_q(h);
        end
      end
      ip_accuracy.push_back(record);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NC; c++) ip_pending[c].delete();
    end else if (enabled[U_IP]) begin
      for (int c = 0; c < NC; c++) begin
        if (re_valid[c] && re_ready[c]) ip_take_re(c);
        if (ch_valid[c] && ch_ready[c]) ip_check_ch(c);
      end
    end
  end

  // equalizer: channel beats in, equalized layers and sinr out

  mon_eq_beat eq_expect[NC][$];
  mon_ch_beat eq_first[NC];
  int eq_pairs[NC];
  int eq_spatial_res[NC];
  longint eq_sinr_sum[NC];
  longint eq_sinr_report[NC][$];

  function automatic mon_ch_beat eq_capture(input int c);
    mon_ch_beat beat;
    beat = new;
    for (int i = 0; i < 49; i++) beat.words[i] = 0;
    for (int a = 0; a < NA; a++) begin
      logic [`MQR_RE_W-1:0] y;
      y = ch_y[(c*NA+a)*`MQR_RE_W+:`MQR_RE_W];
      beat.words[a] = re_i(y);
      beat.words[4+a] = re_q(y);
      beat.words[8+a] = sext(64'(ch_y_exp[(c*NA+a)*`MQR_EXP_W+:`MQR_EXP_W]), `MQR_EXP_W);
      beat.words[44+a] = sext(64'(ch_h_exp[(c*NA+a)*`MQR_EXP_W+:`MQR_EXP_W]), `MQR_EXP_W);
      for (int p = 0; p < `MQR_MAX_PORTS; p++) begin
        logic [`MQR_RE_W-1:0] h;
        h = ch_h[((c*NA+a)*`MQR_MAX_PORTS+p)*`MQR_RE_W+:`MQR_RE_W];
        beat.words[12+a*4+p] = re_i(h);
        beat.words[28+a*4+p] = re_q(h);
      end
    end
    beat.words[48] = int'(ch_noise[c*`MQR_NOISE_W+:`MQR_NOISE_W]);
    beat.sc = int'(ch_sc[c*`MQR_SC_W+:`MQR_SC_W]);
    beat.tag = ch_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
    beat.last = ch_last[c];
    beat.eos = ch_eos[c];
    beat.left = int'(ch_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]);
    return beat;
  endfunction

  function automatic void eq_push(input int c, input mon_ch_beat beat, input int x_re,
                                  input int x_im, input int sinr);
    mon_eq_beat out;
    out = new;
    foreach (out.x_re[l]) begin
      out.x_re[l] = 0;
      out.x_im[l] = 0;
      out.sinr[l] = 0;
    end
    out.x_re[0] = x_re;
    out.x_im[0] = x_im;
    out.sinr[0] = sinr;
    out.sc = beat.sc;
    out.tag = beat.tag;
    out.last = beat.last;
    out.eos = beat.eos;
    out.left = beat.left;
    eq_expect[c].push_back(out);
  endfunction

  // every layer of a spatial-multiplexing beat, index counting the subframe's REs
  function automatic void eq_push_spatial(input int c, input mon_ch_beat beat,
                                          input logic [`MQR_CTX_FIELD_W-1:0] ctx);
    int x_re[4];
    int x_im[4];
    int sinr[4];
    mqr_dpi_eq_spatial(NA, int'(`MQR_CTX_SCHEME(ctx)), int'(`MQR_CTX_PORTS(ctx)),
                       int'(`MQR_CTX_LAYERS(ctx)), int'(`MQR_CTX_PMI(ctx)), eq_spatial_res[c],
                       beat.words, x_re, x_im, sinr);
    eq_spatial_res[c]++;
    eq_push(c, beat, 0, 0, 0);
    for (int l = 0; l < `MQR_MAX_LAYERS; l++) begin
      eq_expect[c][$].x_re[l] = x_re[l];
      eq_expect[c][$].x_im[l] = x_im[l];
      eq_expect[c][$].sinr[l] = sinr[l];
    end
  endfunction

  // a first beat left alone is paired with an empty second beat of the same exponents
  function automatic void eq_flush(input int c);
    mon_ch_beat empty;
    int x0_re;
    int x0_im;
    int x1_re;
    int x1_im;
    int sinr;
    int port_a;
    int port_b;
    int mode;
    logic [`MQR_CTX_FIELD_W-1:0] ctx;
    if (eq_first[c] == null) return;
    ctx = ctx_of(c, tag_ctx(eq_first[c].tag));
    mode = mqr_dpi_eq_mode(int'(`MQR_CTX_SCHEME(ctx)), int'(`MQR_CTX_PORTS(ctx)));
    port_a = mode == 2 ? eq_pairs[c] % 2 : 0;
    port_b = mode == 2 ? 2 + eq_pairs[c] % 2 : 1;
    empty = new;
    for (int i = 0; i < 49; i++) empty.words[i] = 0;
    for (int i = 8; i < 12; i++) empty.words[i] = eq_first[c].words[i];
    for (int i = 44; i < 48; i++) empty.words[i] = eq_first[c].words[i];
    empty.words[48] = eq_first[c].words[48];
    mqr_dpi_eq_pair(NA, port_a, port_b, eq_first[c].words, empty.words, x0_re, x0_im, x1_re,
                    x1_im, sinr);
    eq_push(c, eq_first[c], x0_re, x0_im, sinr);
    eq_first[c] = null;
    eq_pairs[c]++;
  endfunction

  task automatic eq_take_ch(input int c);
    mon_ch_beat beat;
    logic [`MQR_CTX_FIELD_W-1:0] ctx;
    int mode;
    int x_re;
    int x_im;
    int x1_re;
    int x1_im;
    int sinr;
    beat = eq_capture(c);
    if (stale(c, tag_epoch(beat.tag))) return;
    if (beat.eos) begin
      eq_flush(c);
      eq_push(c, beat, 0, 0, 0);
      eq_pairs[c] = 0;
      eq_spatial_res[c] = 0;
      return;
    end
    ctx = ctx_of(c, tag_ctx(beat.tag));
    mode = mqr_dpi_eq_mode(int'(`MQR_CTX_SCHEME(ctx)), int'(`MQR_CTX_PORTS(ctx)));
    case (mode)
      0: begin
        eq_flush(c);
        mqr_dpi_eq_mrc(NA, beat.words, x_re, x_im, sinr);
        eq_push(c, beat, x_re, x_im, sinr);
      end
      1, 2: begin
        if (eq_first[c] == null) eq_first[c] = beat;
        else begin
          int port_a;
          int port_b;
          port_a = mode == 2 ? eq_pairs[c] % 2 : 0;
          port_b = mode == 2 ? 2 + eq_pairs[c] % 2 : 1;
          mqr_dpi_eq_pair(NA, port_a, port_b, eq_first[c].words, beat.words, x_re, x_im, x1_re,
                          x1_im, sinr);
          eq_push(c, eq_first[c], x_re, x_im, sinr);
          eq_push(c, beat, x1_re, x1_im, sinr);
          eq_first[c] = null;
          eq_pairs[c]++;
        end
      end
      default: begin
        eq_flush(c);
        eq_push_spatial(c, beat, ctx);
      end
    endcase
  endtask

  task automatic eq_check(input int c);
    mon_eq_beat beat;
    logic [`MQR_TAG_W-1:0] tag;
    logic [MAX_LAYERS*2*`MQR_EQ_W-1:0] symbols;
    logic [MAX_LAYERS*`MQR_SINR_W-1:0] sinrs;
    tag = eq_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
    if (stale(c, tag_epoch(tag))) return;
    while (eq_expect[c].size() > 0 && stale(c, tag_epoch(eq_expect[c][0].tag)))
      void'(eq_expect[c].pop_front());
    transactions[U_EQ]++;
    if (eq_expect[c].size() == 0) begin
      fail(U_EQ, transactions[U_EQ], "eq beat with no ch beat to match");
      return;
    end
    beat = eq_expect[c].pop_front();
    symbols = '0;
    sinrs = '0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      symbols[l*2*`MQR_EQ_W+:2*`MQR_EQ_W] = {beat.x_im[l][`MQR_EQ_W-1:0],
                                             beat.x_re[l][`MQR_EQ_W-1:0]};
      sinrs[l*`MQR_SINR_W+:`MQR_SINR_W] = beat.sinr[l][`MQR_SINR_W-1:0];
    end
    `MON_CHECK(U_EQ, transactions[U_EQ], "tag", beat.tag, tag);
    `MON_CHECK(U_EQ, transactions[U_EQ], "eos", beat.eos, eq_eos[c]);
    if (beat.eos) begin
      eq_sinr_report[c].push_back(eq_sinr_sum[c]);
      eq_sinr_sum[c] = 0;
      return;
    end
    `MON_CHECK(U_EQ, transactions[U_EQ], "sc, last, left", {beat.sc, beat.last, beat.left},
               {int'(eq_sc[c*`MQR_SC_W+:`MQR_SC_W]), eq_last[c],
                int'(eq_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W])});
    `MON_CHECK(U_EQ, transactions[U_EQ], $sformatf("sym %0d sc %0d layer symbols", tag_sym(beat.tag),
                                                   beat.sc), symbols,
               eq_sym[c*MAX_LAYERS*2*`MQR_EQ_W+:MAX_LAYERS*2*`MQR_EQ_W]);
    `MON_CHECK(U_EQ, transactions[U_EQ], $sformatf("sym %0d sc %0d sinr", tag_sym(beat.tag), beat.sc),
               sinrs, eq_sinr[c*MAX_LAYERS*`MQR_SINR_W+:MAX_LAYERS*`MQR_SINR_W]);
    eq_sinr_sum[c] += beat.sinr[0];
    if (eq_sinr_sum[c] > 64'hffffffff) eq_sinr_sum[c] = 64'hffffffff;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NC; c++) begin
        eq_expect[c].delete();
        eq_first[c] = null;
        eq_pairs[c] = 0;
        eq_spatial_res[c] = 0;
        eq_sinr_sum[c] = 0;
        eq_sinr_report[c].delete();
      end
    end else if (enabled[U_EQ]) begin
      for (int c = 0; c < NC; c++) begin
        if (carrier_clear[c]) begin
          eq_first[c] = null;
          eq_pairs[c] = 0;
          eq_spatial_res[c] = 0;
          eq_sinr_sum[c] = 0;
        end
        if (eq_meas_valid[c]) begin
          if (eq_sinr_report[c].size() == 0)
            fail(U_EQ, transactions[U_EQ], "eq_meas_valid with no token before it");
          else
            `MON_CHECK(U_EQ, transactions[U_EQ], "subframe sinr sum", eq_sinr_report[c].pop_front(),
                       eq_meas_sinr[c*32+:32]);
        end
        if (ch_valid[c] && ch_ready[c]) eq_take_ch(c);
        if (eq_valid[c] && eq_ready[c]) eq_check(c);
      end
    end
  end

  // demapper: equalized layers in, llr beats out

  mon_dm_beat dm_expect[NC][$];
  int dm_epoch[NC][$];

  task automatic dm_take_eq(input int c);
    logic [`MQR_TAG_W-1:0] tag;
    logic [`MQR_CTX_FIELD_W-1:0] ctx;
    int layers;
    tag = eq_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
    if (stale(c, tag_epoch(tag))) return;
    if (eq_eos[c]) begin
      mon_dm_beat beat = new;
      beat.eos = 1;
      beat.ctx = tag_ctx(tag);
      beat.epoch = tag_epoch(tag);
      beat.known_epoch = 1;
      dm_expect[c].push_back(beat);
      return;
    end
    ctx = ctx_of(c, tag_ctx(tag));
    layers = mqr_dpi_num_layers(int'(`MQR_CTX_SCHEME(ctx)), int'(`MQR_CTX_LAYERS(ctx)));
    for (int l = 0; l < layers; l++) begin
      mon_dm_beat beat = new;
      longint word;
      int mod;
      int qm;
      logic [2*`MQR_EQ_W-1:0] symbol;
      symbol = l < MAX_LAYERS ? eq_sym[(c*MAX_LAYERS+l)*2*`MQR_EQ_W+:2*`MQR_EQ_W] : '0;
      mod = mqr_dpi_layer_mod(layers, int'(`MQR_CTX_MOD0(ctx)), int'(`MQR_CTX_MOD1(ctx)), l);
      qm = mqr_dpi_demap(mod, sext(64'(symbol[`MQR_EQ_W-1:0]), `MQR_EQ_W),
                         sext(64'(symbol[2*`MQR_EQ_W-1:`MQR_EQ_W]), `MQR_EQ_W),
                         l < MAX_LAYERS ? int'(eq_sinr[(c*MAX_LAYERS+l)*`MQR_SINR_W+:`MQR_SINR_W]) : 0,
                         int'(cfg_llr_scale[c*`MQR_LLR_SCALE_W+:`MQR_LLR_SCALE_W]), word);
      beat.data = word;
      beat.x_i = sext(64'(symbol[`MQR_EQ_W-1:0]), `MQR_EQ_W);
      beat.x_q = sext(64'(symbol[2*`MQR_EQ_W-1:`MQR_EQ_W]), `MQR_EQ_W);
      beat.sinr = l < MAX_LAYERS ? int'(eq_sinr[(c*MAX_LAYERS+l)*`MQR_SINR_W+:`MQR_SINR_W]) : 0;
      beat.mod = mod;
      beat.keep = 8'((1 << qm) - 1);
      beat.group_last = l == layers - 1;
      beat.last = eq_last[c] && l == layers - 1;
      beat.user = '0;
      beat.user[`MQR_LLR_USER_CARRIER_LSB] = c[0];
      beat.user[`MQR_LLR_USER_SF_LSB+:`MQR_SF_W] = `MQR_TAG_SF(tag);
      beat.user[`MQR_LLR_USER_SYM_LSB+:`MQR_SYM_W] = `MQR_TAG_SYM(tag);
      beat.user[`MQR_LLR_USER_LAYER_LSB+:`MQR_LAYER_W] = l[`MQR_LAYER_W-1:0];
      beat.eos = 0;
      beat.ctx = tag_ctx(tag);
      beat.left = int'(eq_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]);
      beat.epoch = tag_epoch(tag);
      beat.known_epoch = 1;
      dm_expect[c].push_back(beat);
    end
  endtask

  task automatic dm_check(input int c);
    mon_dm_beat beat;
    transactions[U_DM]++;
    if (dm_expect[c].size() == 0) begin
      fail(U_DM, transactions[U_DM], "dm beat with no eq beat to match");
      dm_epoch[c].push_back(int'(cfg_epoch[c]));
      return;
    end
    beat = dm_expect[c].pop_front();
    dm_epoch[c].push_back(beat.epoch);
    `MON_CHECK(U_DM, transactions[U_DM], "eos, ctx", {beat.eos, beat.ctx},
               {dm_eos[c], int'(dm_ctx[c*`MQR_CTX_W+:`MQR_CTX_W])});
    if (beat.eos) return;
    `MON_CHECK(U_DM, transactions[U_DM], $sformatf(
               "user %0h data of symbol (%0d, %0d), sinr %0d, modulation %0d", beat.user, beat.x_i,
               beat.x_q, beat.sinr, beat.mod), beat.data, dm_data[c*64+:64]);
    `MON_CHECK(U_DM, transactions[U_DM], "keep, last, group_last, user",
               {beat.keep, beat.last, beat.group_last, beat.user},
               {dm_keep[c*8+:8], dm_last[c], dm_group_last[c],
                dm_user[c*`MQR_LLR_USER_W+:`MQR_LLR_USER_W]});
    `MON_CHECK(U_DM, transactions[U_DM], "left", beat.left,
               int'(dm_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]));
  endtask

  // arbiter: llr beats of every lane in, m_axis_llr out

  mon_dm_beat arb_queue[NC][$];
  bit arb_group_stale[NC];
  bit arb_lane_group_start[NC];
  int arb_out_carrier;
  bit arb_out_open;
  logic [NC-1:0] arb_waiting_q;

  function automatic bit arb_older(input int lane_a, input int lane_b);
    logic [`MQR_LLR_USER_W-1:0] user_a;
    logic [`MQR_LLR_USER_W-1:0] user_b;
    int sf_diff;
    int sym_a;
    int sym_b;
    int left_a;
    int left_b;
    user_a = dm_user[lane_a*`MQR_LLR_USER_W+:`MQR_LLR_USER_W];
    user_b = dm_user[lane_b*`MQR_LLR_USER_W+:`MQR_LLR_USER_W];
    sf_diff = (int'(user_a[`MQR_LLR_USER_SF_LSB+:`MQR_SF_W]) -
               int'(user_b[`MQR_LLR_USER_SF_LSB+:`MQR_SF_W]) + 10) % 10;
    if (sf_diff >= 5) sf_diff -= 10;
    if (sf_diff != 0) return sf_diff < 0;
    sym_a = int'(user_a[`MQR_LLR_USER_SYM_LSB+:`MQR_SYM_W]);
    sym_b = int'(user_b[`MQR_LLR_USER_SYM_LSB+:`MQR_SYM_W]);
    if (sym_a != sym_b) return sym_a < sym_b;
    left_a = int'(dm_left[lane_a*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]);
    left_b = int'(dm_left[lane_b*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]);
    if (left_a != left_b) return left_a > left_b;
    return lane_a < lane_b;
  endfunction

  task automatic arb_take_dm(input int c);
    mon_dm_beat beat;
    int epoch;
    epoch = dm_epoch[c].size() > 0 ? dm_epoch[c].pop_front() : int'(cfg_epoch[c]);
    if (dm_eos[c]) begin
      transactions[U_ARB]++;
      `MON_CHECK(U_ARB, transactions[U_ARB], "arb_ctx_free with the token", {1'b1, dm_ctx[c*`MQR_CTX_W+:`MQR_CTX_W]},
                 {arb_ctx_free[c], arb_ctx_free_ctx[c*`MQR_CTX_W+:`MQR_CTX_W]});
      begin
        int held;
        held = 0;
        for (int i = 0; i < arb_queue[c].size(); i++)
          if (arb_queue[c][i].ctx == int'(dm_ctx[c*`MQR_CTX_W+:`MQR_CTX_W]) && !arb_queue[c][i].stale)
            held++;
        checks[U_ARB]++;
        if (held > 2)
          mismatch(U_ARB, transactions[U_ARB], $sformatf("carrier %0d ctx %0d freed with beats still queued", c,
                                                       int'(dm_ctx[c*`MQR_CTX_W+:`MQR_CTX_W])),
                   "at most 2", $sformatf("%0d", held));
      end
      arb_lane_group_start[c] = 1;
      return;
    end

    // older symbol first, judged on lanes that held a group start since the cycle before
    if (arb_lane_group_start[c] && NC > 1) begin
      for (int o = 0; o < NC; o++) begin
        if (o != c && dm_valid[o] && arb_waiting_q[o] && arb_lane_group_start[o] && !dm_eos[o] &&
            arb_older(o, c)) begin
          fail(U_ARB, transactions[U_ARB], $sformatf(
               "lane %0d granted over lane %0d, whose group is older or has more left", c, o));
        end
      end
    end

    beat = new;
    beat.data = dm_data[c*64+:64];
    beat.keep = dm_keep[c*8+:8];
    beat.last = dm_last[c];
    beat.user = dm_user[c*`MQR_LLR_USER_W+:`MQR_LLR_USER_W];
    beat.group_last = dm_group_last[c];
    beat.ctx = int'(dm_ctx[c*`MQR_CTX_W+:`MQR_CTX_W]);
    beat.epoch = epoch;
    beat.group_first = arb_lane_group_start[c];
    if (beat.group_first) arb_group_stale[c] = epoch != int'(cfg_epoch[c]) || !cfg_input_en[c];
    beat.stale = arb_group_stale[c];
    arb_queue[c].push_back(beat);
    arb_lane_group_start[c] = dm_group_last[c];
  endtask

  task automatic arb_check_out();
    int c;
    mon_dm_beat beat;
    c = int'(m_axis_llr_tuser[`MQR_LLR_USER_CARRIER_LSB]);
    transactions[U_ARB]++;
    if (c >= NC) begin
      fail(U_ARB, transactions[U_ARB], "tuser names a carrier that is not built");
      return;
    end
    if (arb_out_open && arb_out_carrier != c)
      fail(U_ARB, transactions[U_ARB], $sformatf(
           "carrier %0d beat inside a group of carrier %0d", c, arb_out_carrier));
    while (arb_queue[c].size() > 0 && arb_queue[c][0].stale) void'(arb_queue[c].pop_front());
    if (arb_queue[c].size() == 0) begin
      fail(U_ARB, transactions[U_ARB], $sformatf("carrier %0d beat never offered by its lane", c));
      return;
    end
    beat = arb_queue[c].pop_front();
    `MON_CHECK(U_ARB, transactions[U_ARB], $sformatf("user %0h data", beat.user), beat.data,
               m_axis_llr_tdata);
    `MON_CHECK(U_ARB, transactions[U_ARB], "keep, last, user", {beat.keep, beat.last, beat.user},
               {m_axis_llr_tkeep, m_axis_llr_tlast, m_axis_llr_tuser});
    arb_out_open = !beat.group_last;
    arb_out_carrier = c;
  endtask

  // the arbiter takes each beat's epoch from the demapper check, so both run in one block
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NC; c++) begin
        dm_expect[c].delete();
        dm_epoch[c].delete();
        arb_queue[c].delete();
        arb_group_stale[c] = 0;
        arb_lane_group_start[c] = 1;
      end
      arb_out_open = 0;
      arb_out_carrier = 0;
      arb_waiting_q <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (enabled[U_DM] && eq_valid[c] && eq_ready[c]) dm_take_eq(c);
        if (dm_valid[c] && dm_ready[c]) begin
          if (enabled[U_DM]) dm_check(c);
          else dm_epoch[c].push_back(int'(cfg_epoch[c]));
        end
      end

      if (enabled[U_ARB]) begin
        for (int c = 0; c < NC; c++) begin
          if (arb_ctx_free[c] && !(dm_valid[c] && dm_ready[c] && dm_eos[c]))
            fail(U_ARB, transactions[U_ARB], $sformatf("arb_ctx_free of carrier %0d with no token", c));
          if (dm_valid[c] && dm_ready[c]) arb_take_dm(c);
        end
        if (m_axis_llr_tvalid && m_axis_llr_tready) arb_check_out();
      end else begin
        for (int c = 0; c < NC; c++)
          if (dm_valid[c] && dm_ready[c] && dm_epoch[c].size() > 0) void'(dm_epoch[c].pop_front());
      end
      for (int c = 0; c < NC; c++) arb_waiting_q[c] <= dm_valid[c] && !dm_ready[c];
    end
  end

  // stream rules: a stalled beat holds its payload

  logic td_hold;
  logic [`MQR_LANE_W+`MQR_COND_SAMPLE_W+3+`MQR_TAG_W-1:0] td_payload;
  logic [NC-1:0] re_hold;
  logic [NC-1:0] ch_hold;
  logic [NC-1:0] eq_hold;
  logic [NC-1:0] dm_hold;
  logic [255:0] re_payload[NC];
  logic [255:0] ch_payload[NC];
  logic [255:0] eq_payload[NC];
  logic [255:0] dm_payload[NC];
  logic llr_hold;
  logic [63+8+1+`MQR_LLR_USER_W:0] llr_payload;

  function automatic logic [255:0] re_word(input int c);
    return {re_data[c*NA*`MQR_RE_W+:NA*`MQR_RE_W], re_exp[c*NA*`MQR_EXP_W+:NA*`MQR_EXP_W], re_sc[c*`MQR_SC_W+:`MQR_SC_W],
            re_tag[c*`MQR_TAG_W+:`MQR_TAG_W], re_last[c], re_eos[c],
            re_left[c*`MQR_RE_LEFT_W+:`MQR_RE_LEFT_W]};
  endfunction

  function automatic logic [255:0] ch_word(input int c);
    return {ch_y[c*NA*`MQR_RE_W+:NA*`MQR_RE_W], ch_y_exp[c*NA*`MQR_EXP_W+:NA*`MQR_EXP_W],
            ch_sc[c*`MQR_SC_W+:`MQR_SC_W],
            ch_tag[c*`MQR_TAG_W+:`MQR_TAG_W], ch_last[c], ch_eos[c],
            ch_noise[c*`MQR_NOISE_W+:`MQR_NOISE_W]};
  endfunction

  function automatic logic [255:0] eq_word(input int c);
    return {eq_sym[c*MAX_LAYERS*2*`MQR_EQ_W+:MAX_LAYERS*2*`MQR_EQ_W], eq_sc[c*`MQR_SC_W+:`MQR_SC_W],
            eq_tag[c*`MQR_TAG_W+:`MQR_TAG_W], eq_last[c], eq_eos[c]};
  endfunction

  function automatic logic [255:0] dm_word(input int c);
    return {dm_data[c*64+:64], dm_keep[c*8+:8], dm_last[c],
            dm_user[c*`MQR_LLR_USER_W+:`MQR_LLR_USER_W], dm_group_last[c], dm_eos[c],
            dm_ctx[c*`MQR_CTX_W+:`MQR_CTX_W]};
  endfunction

  function automatic string stream_name(input string kind, input int c);
    return c < 0 ? kind : $sformatf("%s[%0d]", kind, c);
  endfunction

  // a carrier below zero names a stream that has none
  function automatic void stream_rule(input string kind, input int c, input bit held, input bit valid,
                                      input logic [255:0] earlier, input logic [255:0] current);
    if (!held) return;
    transactions[U_STREAM]++;
    `MON_CHECK(U_STREAM, transactions[U_STREAM], {stream_name(kind, c), " valid held"}, 1, valid);
    if (valid)
      `MON_CHECK(U_STREAM, transactions[U_STREAM], {stream_name(kind, c), " payload held"}, earlier,
                 current);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      td_hold <= 0;
      re_hold <= '0;
      ch_hold <= '0;
      eq_hold <= '0;
      dm_hold <= '0;
      llr_hold <= 0;
    end else begin
      if (enabled[U_STREAM]) begin
        stream_rule("td", -1, td_hold, td_valid, 256'(td_payload),
                    256'({td_lane, td_data, td_first, td_last, td_eos, td_tag}));
        for (int c = 0; c < NC; c++) begin
          stream_rule("re", c, re_hold[c], re_valid[c], re_payload[c], re_word(c));
          stream_rule("ch", c, ch_hold[c], ch_valid[c], ch_payload[c], ch_word(c));
          stream_rule("eq", c, eq_hold[c], eq_valid[c], eq_payload[c], eq_word(c));
          stream_rule("dm", c, dm_hold[c], dm_valid[c], dm_payload[c], dm_word(c));
        end
        stream_rule("m_axis_llr", -1, llr_hold, m_axis_llr_tvalid, 256'(llr_payload),
                    256'({m_axis_llr_tdata, m_axis_llr_tkeep, m_axis_llr_tlast, m_axis_llr_tuser}));
      end
      // a payload is compared only in the cycle after a stall, so it is kept only then
      td_hold <= td_valid && !td_ready;
      if (td_valid && !td_ready) td_payload <= {td_lane, td_data, td_first, td_last, td_eos, td_tag};
      for (int c = 0; c < NC; c++) begin
        re_hold[c] <= re_valid[c] && !re_ready[c];
        ch_hold[c] <= ch_valid[c] && !ch_ready[c];
        eq_hold[c] <= eq_valid[c] && !eq_ready[c];
        dm_hold[c] <= dm_valid[c] && !dm_ready[c];
        if (re_valid[c] && !re_ready[c]) re_payload[c] <= re_word(c);
        if (ch_valid[c] && !ch_ready[c]) ch_payload[c] <= ch_word(c);
        if (eq_valid[c] && !eq_ready[c]) eq_payload[c] <= eq_word(c);
        if (dm_valid[c] && !dm_ready[c]) dm_payload[c] <= dm_word(c);
      end
      llr_hold <= m_axis_llr_tvalid && !m_axis_llr_tready;
      if (m_axis_llr_tvalid && !m_axis_llr_tready)
        llr_payload <= {m_axis_llr_tdata, m_axis_llr_tkeep, m_axis_llr_tlast, m_axis_llr_tuser};
    end
  end

  // summary

  final begin
    int queued;
    if (enabled[U_FE])
      $display("[frontend] srch: chain restarts found %0d, output times in flight after a flush %0d", hb_resyncs,
               hb_in_flight);
    for (int u = 0; u < UNITS; u++) begin
      if (!enabled[u]) $display("[%s] monitors: switched off, not checked", unit_name[u]);
      else if (transactions[u] == 0)
        $display("[%s] monitors: no transaction seen, not checked", unit_name[u]);
      else if (printed[u] < mismatches[u])
        $display("[%s] monitors: %0d checks, %0d mismatches (%0d transactions, first %0d printed)",
                 unit_name[u], checks[u], mismatches[u], transactions[u], max_print);
      else
        $display("[%s] monitors: %0d checks, %0d mismatches (%0d transactions)", unit_name[u],
                 checks[u], mismatches[u], transactions[u]);
    end
    if (enabled[U_FFT] && transactions[U_FFT] != 0) begin
      string counts;
      counts = "";
      foreach (fft_occupancy_symbols[c]) counts = {counts, $sformatf(" %0d", fft_occupancy_symbols[c])};
      $display("[fft] model: %0d symbols saturated; symbols by occupancy term 0 to 11:%s",
               fft_sat_symbols, counts);
    end
    queued = 0;
    for (int c = 0; c < NC; c++) queued += arb_queue[c].size();
    if (queued > 0)
      $display("[arbiter] monitors: %0d llr beats accepted from the lanes had not left at the end",
               queued);
  end

endmodule

// sss detector: the search stream and the candidates in, the search result out; bound to
// mqr_sss_detect itself, so its ports are the unit's own
module mqr_sss_monitor
  import mqr_monitors_pkg::*;
#(
    parameter integer NUM_ANTENNAS = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                         cfg_search_start,
    input wire                         cfg_search_abort,
    input wire                         cfg_tdd,
    input wire [`MQR_HALFFRAMES_W-1:0] cfg_search_halfframes,

    input wire                     s_srch_valid,
    input wire [   `MQR_ANT_W-1:0] s_srch_ant,
    input wire [`MQR_SAMPLE_W-1:0] s_srch_data,
    input wire [ `MQR_COUNT_W-1:0] s_srch_time,

    input wire                       s_cand_valid,
    input wire [`MQR_CAND_IDX_W-1:0] s_cand_idx,
    input wire [    `MQR_ROOT_W-1:0] s_cand_root,
    input wire [    `MQR_TIME_W-1:0] s_cand_time,
    input wire [    `MQR_FHYP_W-1:0] s_cand_fhyp,
    input wire [  `MQR_METRIC_W-1:0] s_cand_metric,
    input wire                       pss_done,

    input wire                      sss_done,
    input wire                      sss_found,
    input wire [`MQR_CELL_ID_W-1:0] sss_cell_id,
    input wire [   `MQR_TIME_W-1:0] sss_frame_time,
    input wire                      sss_cp_ext,
    input wire [ `MQR_METRIC_W-1:0] sss_metric,
    input wire                      sss_busy
);

  localparam integer NA = NUM_ANTENNAS;
  localparam integer CYCLES_PER_INSTANT = 160;
  // eight candidates of C + 1 half-frames with C at most 8, and two half-frames spare
  localparam integer MAX_INSTANTS = 74 * 9600;
  localparam integer MAX_WORDS = MAX_INSTANTS * `MQR_MAX_ANTENNAS;

  import "DPI-C" function void mqr_sss_detect(
    input int num_antennas,
    input int tdd,
    input int halfframes,
    input int num_instants,
    input int unsigned samples[MAX_WORDS],
    input int unsigned times[MAX_INSTANTS],
    input int start_instant,
    input int num_cands,
    input int unsigned cands[32],
    output int unsigned result[5]
  );
  import "DPI-C" function int mqr_model_sss_trace(
    input int k,
    output int unsigned words[32]
  );

  bit enabled;
  int max_print;
  longint checks;
  longint mismatches;
  longint transactions;
  longint aborted;
  longint cycle_checks;
  int printed;

  // search state as the unit's ports define it
  int tdd_sampled;
  int halfframes_sampled;
  int unsigned cands[32];
  int cand_count;
  bit detecting;
  bit holding;
  longint cycle;
  longint pss_done_cycle;
  logic [`MQR_CELL_ID_W+`MQR_TIME_W+`MQR_METRIC_W+1:0] held;

  // instants collected since pss_done
  int unsigned samples[MAX_WORDS];
  int unsigned times[MAX_INSTANTS];
  longint instant_cycle[MAX_INSTANTS];
  int num_instants;
  bit overrun;
  int next_ant;
  int unsigned part_data[`MQR_MAX_ANTENNAS];
  int unsigned part_time[`MQR_MAX_ANTENNAS];
  longint part_cycle;
  longint last_instant_cycle;
  longint irregular;
  longint split_times;

  function automatic void mismatch(input string what, input string expected, input string got);
    mismatches++;
    sss_mismatched++;
    if (printed < max_print) begin
      printed++;
      $error("%0t sss txn %0d %s: expected %s got %s", $time, transactions, what, expected, got);
    end
  endfunction

  function automatic void check(input string what, input longint expected, input longint got);
    checks++;
    if (expected != got) mismatch(what, $sformatf("%0d", expected), $sformatf("%0d", got));
  endfunction

  function automatic void fail(input string what);
    checks++;
    mismatch(what, "-", "-");
  endfunction

  function automatic logic [`MQR_CELL_ID_W+`MQR_TIME_W+`MQR_METRIC_W+1:0] result_word();
    return {sss_found, sss_cp_ext, sss_cell_id, sss_frame_time, sss_metric};
  endfunction

  // the candidates and the model's view of each, printed after a mismatch
  function automatic void report_candidates();
    int unsigned words[32];
    for (int k = 0; k < cand_count && k < 8; k++) begin
      $display("[sss] candidate %0d: root %0d time %0d fhyp %0d metric %0d", k, cands[4*k],
               cands[4*k+1], cands[4*k+2], cands[4*k+3]);
      if (mqr_model_sss_trace(k, words) != 0) begin
        $display("[sss]   model: best %0d of sum %0d (group %0d, half %0d, cp %0d), %s", words[0],
                 {words[2], words[1]}, words[3], words[4], words[5],
                 words[6] ? "passes" : "fails the test");
        for (int i = 0; i < int'(words[7]); i++)
          $display("[sss]   model capture %0d: time %0d, estimate %0d, last instant %0d at cycle %0d",
                   i, words[8+3*i], int'(words[9+3*i]), words[10+3*i],
                   words[10+3*i] < num_instants ? instant_cycle[words[10+3*i]] : -1);
      end
    end
  endfunction

  // cycles from the beat that ended the model's last capture to sss_done, for the log
  function automatic void last_capture_latency();
    int unsigned words[32];
    int last;
    last = -1;
    for (int k = 0; k < cand_count; k++)
      if (mqr_model_sss_trace(k, words) != 0 && words[7] != 0) last = int'(words[10+3*(words[7]-1)]);
    if (last >= 0 && last < num_instants)
      $display("[sss] txn %0d: sss_done %0d cycles after the beat that ended the last capture", transactions,
               cycle - instant_cycle[last]);
  endfunction

  task automatic compare_result();
    int unsigned result[5];
    int earlier;
    transactions++;
    earlier = int'(mismatches);
    if (overrun) begin
      fail($sformatf("more than %0d instants between pss_done and sss_done, not checked",
                     MAX_INSTANTS));
      return;
    end
    if (cand_count > 8) begin
      fail($sformatf("%0d candidate beats, more than eight", cand_count));
      cand_count = 8;
    end
    if (cand_count == 0) check("sss_done cycles after pss_done of an empty list", 2,
                               cycle - pss_done_cycle);
    mqr_sss_detect(NA, tdd_sampled, halfframes_sampled, num_instants, samples, times, 0,
                   cand_count, cands, result);
    if (int'(result[0]) < 0) begin
      fail($sformatf("sss_done after %0d instants, before the model's last capture ended",
                     num_instants));
    end else begin
      check("found", result[0], sss_found);
      check("cell id", result[1], sss_cell_id);
      check("frame time", result[2], sss_frame_time);
      check("cp ext", result[3], sss_cp_ext);
      check("metric", result[4], sss_metric);
    end
    last_capture_latency();
    if (int'(mismatches) != earlier) begin
      $display("[sss] %0d candidates, tdd %0d, H %0d, %0d instants from cycle %0d", cand_count,
               tdd_sampled, halfframes_sampled, num_instants, pss_done_cycle + 1);
      report_candidates();
    end
    sss_compared++;
  endtask

  // one beat of the search stream; an instant is kept once every antenna has a beat in order
  function automatic void collect_beat();
    int ant = int'(s_srch_ant);
    if (ant == 0) begin
      next_ant = 0;
      part_cycle = cycle;
    end
    if (ant != next_ant) begin
      // the beats of an instant that began before the capture was armed cannot open it
      next_ant = -1;
      return;
    end
    part_data[ant] = s_srch_data;
    part_time[ant] = s_srch_time;
    next_ant++;
    if (next_ant < NA) return;
    next_ant = -1;
    if (num_instants >= MAX_INSTANTS) begin
      overrun = 1;
      return;
    end
    for (int a = 0; a < NA; a++) begin
      samples[num_instants*NA+a] = part_data[a];
      if (part_time[a] != part_time[0]) split_times++;
    end
    times[num_instants] = part_time[NA-1];
    instant_cycle[num_instants] = cycle;
    if (num_instants > 0 && part_cycle - last_instant_cycle != CYCLES_PER_INSTANT) irregular++;
    last_instant_cycle = part_cycle;
    num_instants++;
  endfunction

  initial begin
    if (!$value$plusargs("mon_print=%d", max_print)) max_print = 20;
    enabled = !$test$plusargs("mon_none") && !$test$plusargs("mon_off_sss");
    sss_monitor_on = enabled;
    checks = 0;
    mismatches = 0;
    transactions = 0;
    aborted = 0;
    cycle_checks = 0;
    printed = 0;
    irregular = 0;
    split_times = 0;
    cycle = 0;
    detecting = 0;
    holding = 0;
    cand_count = 0;
    next_ant = -1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      detecting = 0;
      holding = 0;
      cand_count = 0;
      next_ant = -1;
    end else if (enabled) begin
      // busy from the cycle after pss_done through the sss_done cycle
      cycle_checks++;
      if (sss_busy !== detecting)
        mismatch($sformatf("sss_busy at cycle %0d", cycle), $sformatf("%0d", detecting),
                 $sformatf("%0d", sss_busy));

      // results hold from sss_done until the next start
      if (holding && !sss_done && !cfg_search_start) begin
        if (result_word() !== held) begin
          mismatch($sformatf("result held since sss_done, at cycle %0d", cycle),
                   $sformatf("%0h", held), $sformatf("%0h", result_word()));
          holding = 0;
        end
      end

      if (sss_done) begin
        if (!detecting) fail($sformatf("sss_done at cycle %0d with no candidate list pending", cycle));
        else compare_result();
        detecting = 0;
        holding = 1;
        held = result_word();
      end else if (detecting && s_srch_valid) begin
        collect_beat();
      end

      if (s_cand_valid && !cfg_search_start && !cfg_search_abort) begin
        cands[4*s_cand_idx+0] = s_cand_root;
        cands[4*s_cand_idx+1] = s_cand_time;
        cands[4*s_cand_idx+2] = s_cand_fhyp;
        cands[4*s_cand_idx+3] = s_cand_metric;
        cand_count++;
      end

      if (pss_done && !cfg_search_start && !cfg_search_abort) begin
        if (detecting) fail($sformatf("pss_done at cycle %0d while a list is processed", cycle));
        detecting = 1;
        pss_done_cycle = cycle;
        num_instants = 0;
        overrun = 0;
        next_ant = -1;
      end

      if (cfg_search_start || cfg_search_abort) begin
        if (detecting) aborted++;
        detecting = 0;
        cand_count = 0;
      end
      if (cfg_search_start) begin
        holding = 0;
        tdd_sampled = cfg_tdd;
        halfframes_sampled = cfg_search_halfframes;
      end
    end
  end

  final begin
    if (!enabled) $display("[sss] monitors: switched off by plusarg, not checked");
    else if (transactions == 0) $display("[sss] monitors: no transaction seen, not checked");
    else
      $display("[sss] monitors: %0d checks, %0d mismatches (%0d transactions, %0d aborted, busy and held result checked in %0d cycles)",
               checks, mismatches, transactions, aborted, cycle_checks);
    if (irregular != 0)
      $display("[sss] monitors: %0d instants were not %0d cycles after the one before, which the model's arming delay assumes",
               irregular, CYCLES_PER_INSTANT);
    if (split_times != 0)
      $display("[sss] monitors: %0d beats carried another time than antenna 0 of their instant",
               split_times);
  end

endmodule
