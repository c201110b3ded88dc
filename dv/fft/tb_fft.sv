`include "mqr_defs.vh"

module tb_fft;

  parameter int NUM_CARRIERS = 2;
  parameter int NUM_ANTENNAS = 4;

  localparam int LANES = NUM_CARRIERS * NUM_ANTENNAS;
  localparam int MAX_N = 2048;
  localparam int LATENCY = 49;
  localparam real SQNR_MIN = 60.0;
  localparam real OFDM_SQNR_MIN = 110.0;
  localparam real RMS_SLACK_DB = 1.0;
  localparam real CLIP_MARGIN = 4.0;
  localparam real BIN_MAX = 8388607.0;
  localparam real BIN_MIN = -8388608.0;
  localparam int IQ_W = `MQR_COND_W;
  localparam int IQ_MAX = (1 << (IQ_W - 1)) - 1;
  localparam int DC_BINS = 8;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int SAMPLE_CYCLES = 10;
  localparam int CP_SAMPLES = 144;
  localparam int ORDER_SLACK = 4;

  localparam int KIND_RANDOM = 0;
  localparam int KIND_TONE = 1;
  localparam int KIND_CORNER = 2;
  localparam int KIND_TOKEN = 3;
  localparam int KIND_OFDM = 4;
  localparam int BANDWIDTHS = 6;

  // used subcarriers, size code and bin rms range of the specification per bandwidth
  localparam int BW_NUSED[BANDWIDTHS] = '{72, 180, 300, 600, 900, 1200};
  localparam int BW_NSIZE[BANDWIDTHS] = '{0, 1, 2, 3, 4, 4};
  localparam real BW_RMS_LOW[BANDWIDTHS] = '{-27.6, -28.6, -27.8, -27.8, -26.5, -27.8};
  localparam real BW_RMS_HIGH[BANDWIDTHS] = '{-21.6, -22.6, -21.8, -21.8, -20.5, -21.8};

  import "DPI-C" function void fft_ref_ofdm(
    input int n,
    input int nused,
    input int order,
    input real level_db,
    input int seed,
    output longint unsigned samples[MAX_N]
  );
  import "DPI-C" function void fft_ref_measure(
    input int n,
    input int nused,
    input longint unsigned samples[MAX_N],
    input int bins_re[MAX_N],
    input int bins_im[MAX_N],
    input int exponent,
    input int dc_bins,
    output real sqnr_db,
    output real high,
    output real low,
    output real used_rms_db,
    output real dc_error,
    output real other_error
  );
`ifdef MQR_FFT_BITEXACT
  import "DPI-C" function int mqr_model_fft_occupancy(
    input int bw,
    input int ports_code,
    input int cfi,
    input int rb_count,
    input int tdd,
    input int cpext,
    input int sf,
    input int sym
  );
  import "DPI-C" function int mqr_model_fft_sparse(
    input int nsize,
    input int occupancy,
    input longint unsigned in_words[MAX_N],
    output int out_re[MAX_N],
    output int out_im[MAX_N]
  );
  import "DPI-C" function int mqr_model_fft(
    input int nsize,
    input longint unsigned in_words[MAX_N],
    output int out_re[MAX_N],
    output int out_im[MAX_N]
  );
`endif

  // clock, reset and dut
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic   [  NUM_CARRIERS-1:0] cfg_input_en;
  logic   [  NUM_CARRIERS-1:0] cfg_epoch;
  logic                        td_valid;
  logic                        td_ready;
  logic   [   `MQR_LANE_W-1:0] td_lane;
  logic   [`MQR_COND_SAMPLE_W-1:0] td_data;
  logic                        td_first;
  logic                        td_last;
  logic                        td_eos;
  logic   [    `MQR_TAG_W-1:0] td_tag;
  logic   [         LANES-1:0] rb_slot_free;
  logic   [         LANES-1:0] fft_slot_take;
  logic                        bin_valid;
  logic   [`MQR_FFT_BIN_W*2-1:0] bin_data;
  logic   [`MQR_BIN_IDX_W-1:0] bin_index;
  logic                        bin_first;
  logic                        bin_last;
  logic                        bin_eos;
  logic   [    `MQR_TAG_W-1:0] bin_tag;
  logic   [  NUM_CARRIERS-1:0] fft_busy;
  logic   [  NUM_CARRIERS-1:0] fft_sat;
  longint                      cycle = 0;

  // every context a full 20 MHz allocation, so the occupancy term is 0
  localparam bit [`MQR_CTX_FIELD_W-1:0] FULL_CTX =
      ({`MQR_NRB_MAX{1'b1}} << `MQR_CTX_RB_LSB) | (`MQR_CTX_FIELD_W'(`MQR_BW_20M) << `MQR_CTX_BW_LSB);
  localparam bit [`MQR_RB_COUNT_W-1:0] FULL_COUNT = `MQR_NRB_MAX;
  logic [NUM_CARRIERS-1:0] cfg_tdd = '0;
  logic [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table = {(NUM_CARRIERS * `MQR_NUM_CTX) {FULL_CTX}};
  logic [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_RB_COUNT_W-1:0] ctx_rb_count = {(NUM_CARRIERS * `MQR_NUM_CTX) {FULL_COUNT}};

  always #1 clk = ~clk;

  mqr_fft #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_input_en (cfg_input_en),
      .cfg_epoch    (cfg_epoch),
      .cfg_tdd      (cfg_tdd),
      .ctx_table    (ctx_table),
      .ctx_rb_count (ctx_rb_count),
      .s_td_valid   (td_valid),
      .s_td_ready   (td_ready),
      .s_td_lane    (td_lane),
      .s_td_data    (td_data),
      .s_td_first   (td_first),
      .s_td_last    (td_last),
      .s_td_eos     (td_eos),
      .s_td_tag     (td_tag),
      .rb_slot_free (rb_slot_free),
      .fft_slot_take(fft_slot_take),
      .m_bin_valid  (bin_valid),
      .m_bin_data   (bin_data),
      .m_bin_index  (bin_index),
      .m_bin_first  (bin_first),
      .m_bin_last   (bin_last),
      .m_bin_eos    (bin_eos),
      .m_bin_tag    (bin_tag),
      .fft_busy     (fft_busy),
      .fft_sat      (fft_sat)
  );

  // results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("[%0d] FAIL %s", cycle, what);
    end
  endfunction

  // symbols and tokens
  class Item;
    int                           key;
    int                           lane;
    int                           carrier;
    int                           nsize;
    int                           size;
    int                           kind;
    int                           tone_bin;
    int                           nused;
    int                           scale_bits;
    int                           band;
    real                          level_db;
    bit                           token;
    bit                           stale;
    longint unsigned              samples       [MAX_N];
    bit          [`MQR_TAG_W-1:0] tag;
    longint                       complete_cycle         = -1;
    int                           seq                    = -1;
    longint                       take_cycle             = -1;
    bit                           started;
    bit                           done;
    // for a token: the symbol it follows straight away, or a symbol that entered an idle unit as it does
    Item                          follows;
    Item                          idle_reference;
  endclass

  typedef struct {
    longint at;
    int order;
    int lane;
    bit [`MQR_COND_SAMPLE_W-1:0] data;
    bit first;
    bit last;
    bit eos;
    int key;
  } beat_t;

  Item    items                [int];
  int     item_by_tag          [bit            [15:0]];
  beat_t  beats                [           $];
  int     next_key = 0;
  int     next_order = 0;
  int     next_seq = 0;
  int     lane_id              [       LANES];
  int     token_id             [NUM_CARRIERS];
  Item    lane_waiting         [       LANES]          [$];
  bit     expect_all_out;
  real    sqnr_worst           [           5];
  real    sweep_worst          [           5];
  int     sweep_clipped        [           5];
  real    ofdm_worst           [  BANDWIDTHS];
  real    ofdm_rms_low         [  BANDWIDTHS];
  real    ofdm_rms_high        [  BANDWIDTHS];
  real    ofdm_dc_error        [  BANDWIDTHS];
  real    ofdm_other_error     [  BANDWIDTHS];
  real    random_dc_error      [           5];
  real    random_other_error   [           5];
  int     sat_counted          [NUM_CARRIERS];
  longint max_beat_delay;
  longint input_stall_cycles;
  longint pipeline_busy_cycles;
  bit     tag_cpext;
  int     sparse_seen          [          12];

  function automatic bit [15:0] tag_code(bit [`MQR_TAG_W-1:0] tag, bit eos);
    return {
      eos,
      `MQR_TAG_CARRIER(tag),
      `MQR_TAG_ANT(tag),
      `MQR_TAG_EPOCH(tag),
      `MQR_TAG_SF(tag),
      `MQR_TAG_SYM(tag)
    };
  endfunction

  function automatic bit [`MQR_TAG_W-1:0] make_tag(int carrier, int antenna, int id, int nsize,
                                                   bit epoch);
    bit [`MQR_TAG_W-1:0] tag = '0;
    `MQR_TAG_CARRIER(tag) = carrier[`MQR_CARRIER_W-1:0];
    `MQR_TAG_ANT(tag) = antenna[`MQR_ANT_W-1:0];
    `MQR_TAG_CTX(tag) = id[`MQR_CTX_W-1:0];
    `MQR_TAG_EPOCH(tag) = epoch;
    `MQR_TAG_SF(tag) = id[7:4];
    `MQR_TAG_SYM(tag) = id[3:0];
    `MQR_TAG_NSIZE(tag) = nsize[`MQR_NSIZE_W-1:0];
    `MQR_TAG_CPEXT(tag) = tag_cpext ? 1'($urandom) : 1'b0;
    `MQR_TAG_SLIP(tag) = $urandom;
    `MQR_TAG_ADV(tag) = $urandom;
    return tag;
  endfunction

  function automatic longint unsigned pack_iq(int i_part, int q_part);
    return 64'({q_part[IQ_W-1:0], i_part[IQ_W-1:0]});
  endfunction

`ifdef MQR_FFT_BITEXACT
  // occupancy term of a symbol by the model, from the context it was written under
  function automatic int context_occupancy(Item item);
    int entry = item.carrier * `MQR_NUM_CTX + int'(`MQR_TAG_CTX(item.tag));
    bit [`MQR_CTX_FIELD_W-1:0] fields = ctx_table[entry*`MQR_CTX_FIELD_W+:`MQR_CTX_FIELD_W];
    bit [`MQR_RB_COUNT_W-1:0] count = ctx_rb_count[entry*`MQR_RB_COUNT_W+:`MQR_RB_COUNT_W];
    return mqr_model_fft_occupancy(
        `MQR_CTX_BW(fields),
        `MQR_CTX_PORTS(fields),
        `MQR_CTX_CFI(fields),
        count,
        cfg_tdd[item.carrier],
        `MQR_TAG_CPEXT(item.tag),
        `MQR_TAG_SF(item.tag),
        `MQR_TAG_SYM(item.tag)
    );
  endfunction
`endif

  // random contexts, half of them with a few RBs allocated
  function automatic void sparse_contexts();
    for (int entry = 0; entry < NUM_CARRIERS * `MQR_NUM_CTX; entry++) begin
      bit [`MQR_CTX_FIELD_W-1:0] fields = '0;
      bit [`MQR_NRB_MAX-1:0] bitmap = '0;
      int allocated = ($urandom_range(1)) ? $urandom_range(8) : $urandom_range(`MQR_NRB_MAX);
      for (int r = 0; r < allocated; r++) begin
        bitmap[$urandom_range(`MQR_NRB_MAX-1)] = 1'b1;
      end
      `MQR_CTX_BW(fields) = $urandom;
      `MQR_CTX_PORTS(fields) = $urandom;
      `MQR_CTX_CFI(fields) = $urandom_range(3);
      `MQR_CTX_RB(fields) = bitmap;
      ctx_table[entry*`MQR_CTX_FIELD_W+:`MQR_CTX_FIELD_W] = fields;
      ctx_rb_count[entry*`MQR_RB_COUNT_W+:`MQR_RB_COUNT_W] = `MQR_RB_COUNT_W'($countones(bitmap));
    end
    cfg_tdd = NUM_CARRIERS'($urandom);
  endfunction

  // one symbol of a lane, its samples every spacing cycles from start
  function automatic Item add_symbol(int lane, int nsize, int kind, int scale_bits, longint start,
                                     int spacing, bit epoch = 1'b0, real gain = 1.0);
    Item item = new();
    int  carrier = lane / NUM_ANTENNAS;
    item.key = next_key++;
    item.lane = lane;
    item.carrier = carrier;
    item.nsize = nsize;
    item.size = 128 << nsize;
    item.kind = kind;
    item.scale_bits = scale_bits;
    item.tone_bin = $urandom_range(item.size - 1);
    item.tag = make_tag(carrier, lane % NUM_ANTENNAS, lane_id[lane], nsize, epoch);
    item.stale = (epoch != cfg_epoch[carrier]);
    lane_id[lane] = (lane_id[lane] + 1) % 256;
    for (int p = 0; p < item.size; p++) begin
      int i_part;
      int q_part;
      case (kind)
        KIND_TONE: begin
          real angle = 2.0 * 3.14159265358979323846 * item.tone_bin * p / item.size;
          i_part = $rtoi($floor(IQ_MAX * $cos(angle) + 0.5));
          q_part = $rtoi($floor(IQ_MAX * $sin(angle) + 0.5));
        end
        KIND_CORNER: begin
          i_part = (item.tone_bin % 2) ? IQ_MAX : -IQ_MAX - 1;
          q_part = -IQ_MAX - 1;
        end
        default: begin
          i_part = $rtoi($floor(($signed(IQ_W'($urandom)) >>> scale_bits) * gain + 0.5));
          q_part = $rtoi($floor(($signed(IQ_W'($urandom)) >>> scale_bits) * gain + 0.5));
        end
      endcase
      item.samples[p] = pack_iq(i_part, q_part);
    end
    item.level_db = 20.0 * $log10(gain);
    queue_symbol(item, start, spacing);
    return item;
  endfunction

  // one OFDM-like symbol of a bandwidth at a level below full scale
  function automatic Item add_ofdm(int lane, int band, int order, real level_db, longint start);
    Item item = new();
    int  carrier = lane / NUM_ANTENNAS;
    item.key = next_key++;
    item.lane = lane;
    item.carrier = carrier;
    item.band = band;
    item.nsize = BW_NSIZE[band];
    item.size = 128 << item.nsize;
    item.nused = BW_NUSED[band];
    item.kind = KIND_OFDM;
    item.level_db = level_db;
    item.tag =
        make_tag(carrier, lane % NUM_ANTENNAS, lane_id[lane], item.nsize, cfg_epoch[carrier]);
    lane_id[lane] = (lane_id[lane] + 1) % 256;
    fft_ref_ofdm(item.size, item.nused, order, level_db, item.key, item.samples);
    queue_symbol(item, start, 1);
    return item;
  endfunction

  function automatic void queue_symbol(Item item, longint start, int spacing);
    items[item.key] = item;
    item_by_tag[tag_code(item.tag, 1'b0)] = item.key;
    for (int p = 0; p < item.size; p++) begin
      beat_t beat;
      beat.at = start + longint'(p) * spacing;
      beat.order = next_order++;
      beat.lane = item.lane;
      beat.data = item.samples[p];
      beat.first = (p == 0);
      beat.last = (p == item.size - 1);
      beat.eos = 1'b0;
      beat.key = item.key;
      beats.push_back(beat);
    end
  endfunction

  function automatic Item add_token(int carrier, longint at);
    Item   item = new();
    beat_t beat;
    item.key = next_key++;
    item.lane = carrier * NUM_ANTENNAS;
    item.carrier = carrier;
    item.token = 1'b1;
    item.kind = KIND_TOKEN;
    item.size = 1;
    item.tag = make_tag(carrier, 0, token_id[carrier], 0, cfg_epoch[carrier]);
    token_id[carrier] = (token_id[carrier] + 1) % 256;
    items[item.key] = item;
    item_by_tag[tag_code(item.tag, 1'b1)] = item.key;
    beat.at = at;
    beat.order = next_order++;
    beat.lane = item.lane;
    beat.data = $urandom;
    beat.first = 1'b0;
    beat.last = 1'b0;
    beat.eos = 1'b1;
    beat.key = item.key;
    beats.push_back(beat);
    return item;
  endfunction

  function automatic void sort_beats();
    beats.sort() with (item.at * 64'd1048576 + item.order);
  endfunction

  longint disable_cycle = 0;
  bit     hold_open = 1'b0;

  // td driver
  int     beats_sent_key;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      td_valid <= 1'b0;
    end else begin
      if (td_valid && td_ready) begin
        automatic Item item = items[beats_sent_key];
        if (td_eos || td_last) begin
          item.complete_cycle = cycle;
          item.seq = next_seq++;
          if (!item.token && !item.stale) begin
            lane_waiting[item.lane].push_back(item);
          end
        end
      end
      if (td_valid && !td_ready) begin
        input_stall_cycles++;
      end
      if (!td_valid || td_ready) begin
        if (beats.size() > 0 && beats[0].at <= cycle) begin
          automatic beat_t beat = beats.pop_front();
          automatic Item   item = items[beat.key];
          if (cycle - beat.at > max_beat_delay) begin
            max_beat_delay = cycle - beat.at;
          end
          td_valid <= 1'b1;
          td_lane <= beat.lane[`MQR_LANE_W-1:0];
          td_data <= beat.data;
          td_first <= beat.first;
          td_last <= beat.last;
          td_eos <= beat.eos;
          td_tag <= item.tag;
          beats_sent_key <= beat.key;
        end else begin
          td_valid <= 1'b0;
        end
      end
    end
  end

  // re buffer slots
  int     slots_per_lane;
  int     release_min;
  int     release_max;
  int     credits        [LANES];
  longint release_at     [    $];
  int     release_lane   [    $];
  longint free_since     [LANES];

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_slot_free <= '0;
      for (int l = 0; l < LANES; l++) begin
        credits[l] = slots_per_lane;
        free_since[l] = cycle;
      end
      release_at.delete();
      release_lane.delete();
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (fft_slot_take[l]) begin
          credits[l]--;
        end
      end
      for (int r = release_at.size() - 1; r >= 0; r--) begin
        if (release_at[r] <= cycle) begin
          credits[release_lane[r]]++;
          release_at.delete(r);
          release_lane.delete(r);
        end
      end
      for (int l = 0; l < LANES; l++) begin
        if (credits[l] < 0) begin
          check(1'b0, $sformatf("lane %0d took a slot that was not free", l));
        end
        if ((credits[l] > 0) && !rb_slot_free[l]) begin
          free_since[l] = cycle + 1;
        end
        rb_slot_free[l] <= (credits[l] > 0);
      end
    end
  end

  // slot takes: lane order and oldest first
  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (fft_slot_take[l] && !cfg_input_en[l/NUM_ANTENNAS] && (cycle > disable_cycle + 1)) begin
          check(1'b0, $sformatf("lane %0d took a slot while its carrier was disabled", l));
        end
        if (fft_slot_take[l]) begin
          if (lane_waiting[l].size() == 0) begin
            check(1'b0, $sformatf("lane %0d took a slot with no whole symbol", l));
          end else begin
            automatic Item item = lane_waiting[l].pop_front();
            item.take_cycle = cycle;
            for (int o = 0; o < LANES; o++) begin
              if ((o != l) && (lane_waiting[o].size() > 0)) begin
                automatic Item rival = lane_waiting[o][0];
                automatic bit  token_ahead = 1'b0;
                foreach (items[k]) begin
                  if (items[k].token && (items[k].carrier == rival.carrier) && (items[k].seq >= 0) && !items[k].done &&
                      (items[k].seq < rival.seq)) begin
                    token_ahead = 1'b1;
                  end
                end
                if ((rival.seq < item.seq) && (rival.complete_cycle + ORDER_SLACK <= cycle) && rb_slot_free[o] &&
                    (free_since[o] + ORDER_SLACK <= cycle) && !token_ahead && cfg_input_en[rival.carrier]) begin
                  check(1'b0, $sformatf("lane %0d started before the older symbol of lane %0d", l, o
                        ));
                end
              end
            end
          end
        end
      end
    end
  end

  // drain

  task automatic drain_carrier(int carrier, longint at, longint busy_limit, longint off_cycles);
    int dropped = 0;
    int finishing = 0;
    beat_t kept[$];
    while (cycle < at) @(negedge clk);
    cfg_input_en[carrier] = 1'b0;
    cfg_epoch[carrier] = !cfg_epoch[carrier];
    disable_cycle = cycle;

    // the tracking unit stops after a few beats already in flight
    foreach (beats[b]) begin
      if ((beats[b].lane / NUM_ANTENNAS != carrier) || (beats[b].at <= at + 40)) begin
        kept.push_back(beats[b]);
      end
    end
    beats = kept;
    repeat (3) @(negedge clk);

    // whatever was not started must never come out
    foreach (items[k]) begin
      if ((items[k].carrier == carrier) && (items[k].take_cycle < 0) && !items[k].done) begin
        items[k].stale = 1'b1;
        dropped++;
      end else if ((items[k].carrier == carrier) && !items[k].done) begin
        finishing++;
      end
    end
    $display("drain: carrier %0d disabled with %0d items to drop and %0d to finish", carrier,
             dropped, finishing);
    check((dropped > 0) && (finishing > 0), "drain: the disable lands on waiting and started work");
    for (int l = carrier * NUM_ANTENNAS; l < (carrier + 1) * NUM_ANTENNAS; l++) begin
      lane_waiting[l].delete();
    end
    while (fft_busy[carrier] && (cycle < at + busy_limit)) @(negedge clk);
    check(!fft_busy[carrier], $sformatf(
          "carrier %0d still busy %0d cycles after disable", carrier, cycle - at));
    $display("drain: carrier %0d idle %0d cycles after disable", carrier, cycle - at);
    while (cycle < at + off_cycles) begin
      @(negedge clk);
      if (fft_busy[carrier]) begin
        check(1'b0, $sformatf("carrier %0d busy while disabled", carrier));
        break;
      end
    end
    cfg_input_en[carrier] = 1'b1;
  endtask

  // bin monitor
  Item current;
  int  position;
  int  bins_re      [MAX_N];
  int  bins_im      [MAX_N];
  bit  structure_ok;
  int  exponent;

  function automatic int reverse_bits(int k, int n);
    int r = 0;
    for (int b = 0; b < n; b++) begin
      r |= ((k >> b) & 1) << (n - 1 - b);
    end
    return r;
  endfunction

  function automatic bit same_tag(bit [`MQR_TAG_W-1:0] a, bit [`MQR_TAG_W-1:0] b);
    return a[`MQR_TAG_EXP_LSB-1:0] == b[`MQR_TAG_EXP_LSB-1:0];
  endfunction

  // the symbol must be counted as saturated exactly when its exact bins leave the bin word
  function automatic void finish_symbol(Item item, bit counted);
    real sqnr;
    real high;
    real low;
    real used_rms;
    real dc_error;
    real other_error;
    bit  must_clip;
    bit  must_not_clip;
    check(structure_ok, $sformatf(
          "symbol %0d of lane %0d: bin order, flags and tag", item.key, item.lane));
    fft_ref_measure(item.size, item.nused, item.samples, bins_re, bins_im, exponent, DC_BINS, sqnr,
                    high, low, used_rms, dc_error, other_error);
    must_clip = (high > BIN_MAX + CLIP_MARGIN) || (low < BIN_MIN - CLIP_MARGIN);
    must_not_clip = (high < BIN_MAX - CLIP_MARGIN) && (low > BIN_MIN + CLIP_MARGIN);
    if (counted) begin
      sat_counted[item.carrier]++;
    end
    check(!(must_clip && !counted) && !(must_not_clip && counted), $sformatf(
          "symbol %0d (N %0d, kind %0d): saturation counted %0d, exact bins %.1f to %.1f",
          item.key,
          item.size,
          item.kind,
          counted,
          low,
          high
          ));
    case (item.kind)
      // a full-scale tone leaves the bin word from 1024 points on and fits below
      KIND_TONE: begin
        if (item.size >= 1024)
          check(must_clip && counted, $sformatf("full-scale tone N %0d: saturates and is counted", item.size));
        else check(!must_clip && !counted, $sformatf("full-scale tone N %0d: fits the bin word", item.size));
      end
      // a full-scale constant is judged by its exact bins alone, because one
      // of -32768 at N = 128 lands exactly on the most negative bin
      KIND_CORNER: begin
      end
      KIND_OFDM: begin
        if (sqnr < ofdm_worst[item.band]) ofdm_worst[item.band] = sqnr;
        if (dc_error > ofdm_dc_error[item.band]) ofdm_dc_error[item.band] = dc_error;
        if (other_error > ofdm_other_error[item.band]) ofdm_other_error[item.band] = other_error;
        if (used_rms < ofdm_rms_low[item.band]) ofdm_rms_low[item.band] = used_rms;
        if (used_rms > ofdm_rms_high[item.band]) ofdm_rms_high[item.band] = used_rms;
        check(!counted && (sqnr >= OFDM_SQNR_MIN), $sformatf(
              "OFDM symbol %0d (N %0d, %0d used, %.1f dB): SQNR %.2f dB, saturated %0d",
              item.key,
              item.size,
              item.nused,
              item.level_db,
              sqnr,
              counted
              ));
        check(
            (used_rms >= BW_RMS_LOW[item.band] - RMS_SLACK_DB) &&
                  (used_rms <= BW_RMS_HIGH[item.band] + RMS_SLACK_DB),
            $sformatf(
            "OFDM symbol %0d (N %0d, %0d used, %.1f dB): bin RMS %.2f dB of full scale",
            item.key,
            item.size,
            item.nused,
            item.level_db,
            used_rms
            ));
      end
      default: begin
        if (item.level_db == 0.0) begin
          if ((item.scale_bits == 0) && (sqnr < sqnr_worst[item.nsize]))
            sqnr_worst[item.nsize] = sqnr;
          if ((item.scale_bits == 0) && (dc_error > random_dc_error[item.nsize]))
            random_dc_error[item.nsize] = dc_error;
          if ((item.scale_bits == 0) && (other_error > random_other_error[item.nsize]))
            random_other_error[item.nsize] = other_error;
          check(sqnr >= SQNR_MIN, $sformatf(
                "symbol %0d (N %0d, random, %0d bits dropped): SQNR %.2f dB",
                item.key,
                item.size,
                item.scale_bits,
                sqnr
                ));
        end else begin
          if (sqnr < sweep_worst[item.nsize]) sweep_worst[item.nsize] = sqnr;
          if (counted) sweep_clipped[item.nsize]++;
          check(counted || (sqnr >= SQNR_MIN), $sformatf(
                "symbol %0d (N %0d, random at %.1f dB): SQNR %.2f dB",
                item.key,
                item.size,
                item.level_db,
                sqnr
                ));
        end
      end
    endcase
`ifdef MQR_FFT_BITEXACT
    begin
      int model_re[MAX_N];
      int model_im[MAX_N];
      int model_exp;
      int mismatches = 0;
      int occupancy = context_occupancy(item);
      sparse_seen[occupancy]++;
      model_exp = mqr_model_fft_sparse(item.nsize, occupancy, item.samples, model_re, model_im);
      for (int k = 0; k < item.size; k++) begin
        if ((model_re[k] != bins_re[k]) || (model_im[k] != bins_im[k])) begin
          if (mismatches < 4) begin
            $display("  bin %0d: rtl (%0d, %0d), model (%0d, %0d)", k, bins_re[k], bins_im[k],
                     model_re[k], model_im[k]);
          end
          mismatches++;
        end
      end
      check((mismatches == 0) && (model_exp == exponent), $sformatf(
            "symbol %0d (N %0d, occupancy %0d) bit-exact: %0d bins differ, exponent %0d against %0d",
            item.key,
            item.size,
            occupancy,
            mismatches,
            exponent,
            model_exp
            ));
    end
`endif
    item.done = 1'b1;
  endfunction

  function automatic void token_out(Item token);
    bit ok = 1'b1;
    foreach (items[k]) begin
      Item other = items[k];
      if (!other.token && !other.stale && (other.carrier == token.carrier) && (other.seq >= 0)) begin
        if (other.seq < token.seq && !other.done) begin
          $display("  token %0d passed symbol %0d", token.key, other.key);
          ok = 1'b0;
        end
        if (other.seq > token.seq && other.started) begin
          $display("  symbol %0d passed token %0d", other.key, token.key);
          ok = 1'b0;
        end
      end
    end
    check(ok, $sformatf("token %0d of carrier %0d in order", token.key, token.carrier));
    if (token.follows != null) begin
      automatic longint expected = token.follows.take_cycle + 2 * token.follows.size + LATENCY;
      $display("token %0d after symbol %0d (N %0d): out at %0d, symbol's last bin at %0d", token.key,
               token.follows.key, token.follows.size, cycle, expected - 1);
      check(cycle == expected, $sformatf(
            "token %0d out in the cycle after the last bin of symbol %0d", token.key, token.follows.key));
    end
    if (token.idle_reference != null) begin
      automatic Item reference = token.idle_reference;
      automatic longint start = token.complete_cycle + reference.take_cycle - reference.complete_cycle;
      $display("token %0d alone: accepted at %0d, out at %0d, %0d cycles after its start at %0d", token.key,
               token.complete_cycle, cycle, cycle - start, start);
      check(cycle == start + reference.size + LATENCY, $sformatf(
            "token %0d out %0d cycles after its start, expected Na + %0d = %0d", token.key, cycle - start,
            LATENCY, reference.size + LATENCY));
    end
    token.done = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      current = null;
    end else begin
      if (bin_valid) begin
        pipeline_busy_cycles++;
      end
      if ((fft_sat != '0) && !(bin_valid && bin_last)) begin
        check(1'b0, "saturation counted away from a last bin");
      end
      if (bin_valid && bin_eos) begin
        automatic bit [15:0] code = tag_code(bin_tag, 1'b1);
        check(current == null, "token inside a symbol");
        check(!bin_first && !bin_last && (`MQR_TAG_EXP(bin_tag) == 0), "token flags");
        if (!item_by_tag.exists(code)) begin
          check(1'b0, $sformatf("unknown token tag %h", bin_tag));
        end else begin
          automatic Item token = items[item_by_tag[code]];
          check(!token.done && (token.seq >= 0) && same_tag(bin_tag, token.tag), "token tag");
          token.started = 1'b1;
          token_out(token);
        end
      end else if (bin_valid) begin
        if (bin_first) begin
          automatic bit [15:0] code = tag_code(bin_tag, 1'b0);
          check(current == null, "symbol started inside a symbol");
          if (!item_by_tag.exists(code)) begin
            check(1'b0, $sformatf("unknown symbol tag %h", bin_tag));
          end else begin
            current = items[item_by_tag[code]];
            position = 0;
            structure_ok = same_tag(bin_tag, current.tag) && !current.done && !current.stale;
            exponent = $signed(`MQR_TAG_EXP(bin_tag));
            current.started = 1'b1;
            check(cycle == current.take_cycle + current.size + LATENCY, $sformatf(
                  "symbol %0d first bin at %0d, slot taken at %0d",
                  current.key,
                  cycle,
                  current.take_cycle
                  ));
          end
        end
        if (current != null) begin
          automatic int n = current.nsize + 7;
          automatic int k = reverse_bits(position, n);
          if ((bin_index != k) || (bin_last != (position == current.size - 1)) || (bin_first != (position == 0)) ||
              ($signed(
                  `MQR_TAG_EXP(bin_tag)
              ) != exponent) || !same_tag(
                  bin_tag, current.tag
              )) begin
            structure_ok = 1'b0;
          end
          bins_re[k] = $signed(bin_data[`MQR_FFT_BIN_W-1:0]);
          bins_im[k] = $signed(bin_data[`MQR_FFT_BIN_W+:`MQR_FFT_BIN_W]);
          position++;
          if (position == current.size) begin
            check(fft_sat == (fft_sat & (NUM_CARRIERS'(1) << current.carrier)), $sformatf(
                  "symbol %0d: saturation counted for another carrier", current.key));
            finish_symbol(current, fft_sat[current.carrier]);
            if (!structure_ok) begin
              $display("  structure error in symbol %0d", current.key);
            end
            release_at.push_back(cycle + $urandom_range(release_max, release_min));
            release_lane.push_back(current.lane);
            current = null;
          end
        end
      end else if (current != null) begin
        check(1'b0, $sformatf("gap inside symbol %0d", current.key));
        current = null;
      end
    end
  end

  // test sequencing
  function automatic bit all_out();
    foreach (items[k]) begin
      if (!items[k].done && !items[k].stale) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic reset_dut(int slots, int rel_min, int rel_max);
    rst_n = 1'b0;
    slots_per_lane = slots;
    release_min = rel_min;
    release_max = rel_max;
    items.delete();
    item_by_tag.delete();
    beats.delete();
    for (int l = 0; l < LANES; l++) begin
      lane_waiting[l].delete();
    end
    max_beat_delay = 0;
    input_stall_cycles = 0;
    pipeline_busy_cycles = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic run_until_done(string name, longint budget);
    longint start = cycle;
    sort_beats();
    while (!((beats.size() == 0) && !td_valid && !hold_open && all_out() && (fft_busy == '0))) begin
      @(posedge clk);
      if (cycle - start > budget) begin
        check(1'b0, $sformatf(
              "%s: watchdog after %0d cycles, %0d beats left", name, budget, beats.size()));
        foreach (items[k]) begin
          if (!items[k].done && !items[k].stale) begin
            $display("  item %0d lane %0d token %0d seq %0d not out", k, items[k].lane,
                     items[k].token, items[k].seq);
          end
        end
        return;
      end
    end
    foreach (items[k]) begin
      if (items[k].stale) begin
        check(!items[k].started, $sformatf("%s: dropped item %0d came out", name, k));
      end
    end
    check(all_out() && (beats.size() == 0), $sformatf("%s: every item out", name));
    $display(
        "%s: done in %0d cycles, input stalled %0d cycles, longest beat delay %0d, output busy %0d cycles",
        name, cycle - start, input_stall_cycles, max_beat_delay, pipeline_busy_cycles);
  endtask

  initial begin
    longint base;
    for (int s = 0; s < 5; s++) begin
      sqnr_worst[s]  = 1000.0;
      sweep_worst[s] = 1000.0;
      random_dc_error[s] = 0.0;
      random_other_error[s] = 0.0;
    end
    for (int b = 0; b < BANDWIDTHS; b++) begin
      ofdm_worst[b] = 1000.0;
      ofdm_rms_low[b] = 1000.0;
      ofdm_rms_high[b] = -1000.0;
      ofdm_dc_error[b] = 0.0;
      ofdm_other_error[b] = 0.0;
    end
    cfg_input_en = '1;
    cfg_epoch = '0;
    td_valid = 1'b0;
    td_lane = '0;
    td_data = '0;
    td_first = 1'b0;
    td_last = 1'b0;
    td_eos = 1'b0;
    td_tag = '0;

    // full-scale random symbols and tones at every size on one lane, at one sample per cycle
    reset_dut(8, 50, 50);
    base = cycle + 10;
    for (int nsize = 0; nsize < 5; nsize++) begin
      for (int r = 0; r < 3; r++) begin
        void'(add_symbol(0, nsize, KIND_RANDOM, 0, base, 1));
        base += (128 << nsize);
      end
      for (int r = 1; r <= 6; r++) begin
        void'(add_symbol(0, nsize, KIND_RANDOM, 0, base, 1, 1'b0, 10.0 ** (-0.75 * r / 20.0)));
        base += (128 << nsize);
      end
      void'(add_symbol(0, nsize, KIND_TONE, 0, base, 1));
      base += (128 << nsize);
      void'(add_symbol(0, nsize, KIND_CORNER, 0, base, 1));
      base += (128 << nsize);
    end
    run_until_done("sizes", 200_000);
    for (int s = 0; s < 5; s++) begin
      $display(
          "worst SQNR at N = %0d: %.2f dB full-scale random, %.2f dB random 0.75 to 4.5 dB lower (%0d of 6 saturated)",
          128 << s, sqnr_worst[s], sweep_worst[s], sweep_clipped[s]);
      $display("worst bin error at N = %0d, full-scale random: %.3f LSB within %0d bins of DC, %.3f LSB elsewhere",
               128 << s, random_dc_error[s], DC_BINS, random_other_error[s]);
    end

    // OFDM-like symbols of every bandwidth around the nominal level, on both ends of the lanes
    reset_dut(8, 50, 50);
    base = cycle + 10;
    for (int b = 0; b < BANDWIDTHS; b++) begin
      for (int level = 0; level < 9; level++) begin
        automatic int order = (level % 3 == 0) ? 4 : (level % 3 == 1) ? 16 : 256;
        void'(add_ofdm((level % 2) ? LANES - 1 : 0, b, order, -24.0 + 1.5 * level, base));
        base += 128 << BW_NSIZE[b];
      end
    end
    void'(add_symbol(LANES - 1, 1, KIND_TONE, 0, base, 1));
    run_until_done("ofdm", 400_000);
    for (int b = 0; b < BANDWIDTHS; b++) begin
      $display("OFDM N = %0d, %0d used: worst SQNR %.2f dB, bin RMS %.2f to %.2f dB of full scale",
               128 << BW_NSIZE[b], BW_NUSED[b], ofdm_worst[b], ofdm_rms_low[b], ofdm_rms_high[b]);
      $display("OFDM N = %0d, %0d used: worst bin error %.3f LSB within %0d bins of DC, %.3f LSB elsewhere",
               128 << BW_NSIZE[b], BW_NUSED[b], ofdm_dc_error[b], DC_BINS, ofdm_other_error[b]);
    end

    // mixed sizes and scales back to back over all lanes, with scarce slots and tokens
    reset_dut(2, 0, 3000);
    base = cycle + 10;
    for (int s = 0; s < 48; s++) begin
      automatic int lane = $urandom_range(LANES - 1);
      automatic int nsize = $urandom_range(4);
      void'(add_symbol(lane, nsize, KIND_RANDOM, $urandom_range(12), base, 1));
      base += (128 << nsize);
      if ($urandom_range(5) == 0) begin
        void'(add_token($urandom_range(NUM_CARRIERS - 1), base));
        base += 1;
      end
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      void'(add_token(c, base + c));
    end
    run_until_done("mixed", 600_000);

    // reset with every stage full, then a fresh run that must see none of the old work
    reset_dut(8, 50, 50);
    base = cycle + 10;
    for (int l = 0; l < LANES; l++) begin
      void'(add_symbol(l, 4, KIND_RANDOM, 0, base, 1));
      base += MAX_N;
    end
    sort_beats();
    while (!(bin_valid && (pipeline_busy_cycles > 1000))) @(posedge clk);
    reset_dut(8, 50, 50);
    base = cycle + 10;
    for (int l = 0; l < LANES; l++) begin
      void'(add_symbol(l, l % 5, KIND_RANDOM, 0, base, 1));
      base += 128 << (l % 5);
    end
    run_until_done("reset in traffic", 50_000);

    // a token waits behind an older symbol held for a slot, and holds back a newer one
    reset_dut(1, 4000, 4000);
    base = cycle + 10;
    void'(add_symbol(0, 0, KIND_RANDOM, 0, base, 1));
    void'(add_symbol(0, 0, KIND_RANDOM, 0, base + 128, 1));
    void'(add_token(0, base + 300));
    void'(add_symbol(1, 0, KIND_RANDOM, 0, base + 400, 1));
    run_until_done("token order", 50_000);

    // token latency: a token right behind a symbol leaves in the cycle after its last bin, and a token
    // alone in an idle unit starts as late after its arrival as a symbol does and leaves Na + LATENCY
    // cycles after its start, Na the size of the symbol before it
    reset_dut(8, 50, 50);
    base = cycle + 10;
    for (int t = 0; t < 3; t++) begin
      automatic int nsize = 2 * t;
      automatic int lane = (t == 1) ? LANES - 1 : 0;
      automatic int size = 128 << nsize;
      automatic Item symbol = add_symbol(lane, nsize, KIND_RANDOM, 0, base, 1);
      automatic Item token = add_token(lane / NUM_ANTENNAS, base + size);
      token.follows = symbol;
      token = add_token(lane / NUM_ANTENNAS, base + 3 * size + 300);
      token.idle_reference = symbol;
      base += 3 * size + 600;
    end
    run_until_done("token latency", 50_000);

    // every lane at one sample per 10 cycles, aligned carriers, 20 MHz symbols with tokens
    reset_dut(8, 100, 100);
    base = cycle + 10;
    for (int s = 0; s < 7; s++) begin
      for (int l = 0; l < LANES; l++) begin
        void'(add_symbol(l, 4, KIND_RANDOM, 0, base + l, SAMPLE_CYCLES));
      end
      base += (MAX_N + CP_SAMPLES) * SAMPLE_CYCLES;
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      void'(add_token(c, base - CP_SAMPLES * SAMPLE_CYCLES + LANES + c));
    end
    run_until_done("full load", 400_000);
    check(max_beat_delay <= 2, $sformatf("full load: a beat waited %0d cycles", max_beat_delay));

    // disable the last carrier while its symbols wait, are read and are in the pipeline
    reset_dut(8, 100, 100);
    base = cycle + 10;
    for (int s = 0; s < 2; s++) begin
      for (int l = 0; l < LANES; l++) begin
        void'(add_symbol(l, 4, KIND_RANDOM, 0, base + l, SAMPLE_CYCLES));
      end
      base += (MAX_N + CP_SAMPLES) * SAMPLE_CYCLES;
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      void'(add_token(c, base - CP_SAMPLES * SAMPLE_CYCLES + LANES + c));
    end
    for (int s = 0; s < 2; s++) begin
      for (int l = 0; l < LANES; l++) begin
        void'(add_symbol(l, 4, KIND_RANDOM, 0, base + l, SAMPLE_CYCLES));
      end
      base += (MAX_N + CP_SAMPLES) * SAMPLE_CYCLES;
    end
    sort_beats();
    hold_open = 1'b1;
    fork
      run_until_done("drain", 400_000);
      begin
        automatic int carrier = NUM_CARRIERS - 1;
        automatic
        longint
        off_at = cycle + 10 + 2 * (MAX_N + CP_SAMPLES) * SAMPLE_CYCLES - CP_SAMPLES * SAMPLE_CYCLES +
            (carrier * NUM_ANTENNAS + 1) * MAX_N + MAX_N / 2;
        longint on_at;
        drain_carrier(carrier, off_at, 6 * MAX_N, 8 * MAX_N);
        on_at = cycle + 100;

        // one stale symbol, then fresh ones with the new epoch and a token
        void'(add_symbol(carrier * NUM_ANTENNAS, 1, KIND_RANDOM, 0, on_at, 1, !cfg_epoch[carrier]));
        on_at += 256;
        for (int s = 0; s < 2; s++) begin
          for (int a = 0; a < NUM_ANTENNAS; a++) begin
            void'(add_symbol(
                carrier * NUM_ANTENNAS + a,
                4,
                KIND_RANDOM,
                0,
                on_at + a,
                SAMPLE_CYCLES,
                cfg_epoch[carrier]
            ));
          end
          on_at += (MAX_N + CP_SAMPLES) * SAMPLE_CYCLES;
        end
        void'(add_token(carrier, on_at));
        sort_beats();
        hold_open = 1'b0;
      end
    join

    // full-scale random symbols under random sparse contexts, every sf and sym code
    reset_dut(8, 50, 50);
    tag_cpext = 1'b1;
    for (int c = 0; c < 12; c++) begin
      sparse_seen[c] = 0;
    end
    for (int l = 0; l < LANES; l++) begin
      lane_id[l] = (l * 80) % 256;
    end
    for (int round = 0; round < 4; round++) begin
      sparse_contexts();
      base = cycle + 10;
      for (int r = 0; r < 80; r++) begin
        automatic int nsize = $urandom_range(2);
        automatic int lane = $urandom_range(LANES - 1);
        void'(add_symbol(lane, nsize, KIND_RANDOM, 0, base, 1, cfg_epoch[lane/NUM_ANTENNAS]));
        base += (128 << nsize);
      end
      run_until_done("sparse contexts", 200_000);
    end
`ifdef MQR_FFT_BITEXACT
    begin
      automatic int terms = 0;
      foreach (sparse_seen[c]) begin
        if (sparse_seen[c] != 0) terms++;
      end
      $display("sparse contexts: symbols by occupancy term %p", sparse_seen);
      check(terms >= 7, $sformatf("sparse contexts: %0d occupancy terms seen", terms));
    end
`endif
    tag_cpext = 1'b0;
    ctx_table = {(NUM_CARRIERS * `MQR_NUM_CTX) {FULL_CTX}};
    ctx_rb_count = {(NUM_CARRIERS * `MQR_NUM_CTX) {FULL_COUNT}};
    cfg_tdd = '0;

    for (int c = 0; c < NUM_CARRIERS; c++) begin
      $display("saturated symbols counted on carrier %0d: %0d", c, sat_counted[c]);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_fft failed");
    end
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_fft: cycle watchdog");
  end

endmodule
