  // spatial multiplexing: closed and open loop, every rank the build holds

  localparam int CHANNEL_RANK_ONE = 2;
  localparam int CHANNEL_UNITARY = 3;
  localparam real MMSE_SNR_DB = 30.0;
  // 20 dB below the SNR
  localparam real RANK_ONE_SINR_LIMIT = 10.0;

  typedef struct {
    int ports;
    int scheme;
    int layers;
    int pmi;
    int mod0;
    int mod1;
  } sm_entry_t;

  function automatic sm_entry_t sm(int ports, int scheme, int layers, int pmi, int mod0, int mod1);
    sm_entry_t e;
    e.ports = ports;
    e.scheme = scheme;
    e.layers = layers;
    e.pmi = pmi;
    e.mod0 = mod0;
    e.mod1 = layers > 1 ? mod1 : 0;
    return e;
  endfunction

  function automatic plan_t sm_plan(sm_entry_t e, bit [99:0] rb);
    plan_t p = sf_plan(e.ports, e.scheme, e.mod0, rb);
    p.layers = e.layers;
    p.pmi = e.pmi;
    p.mod1 = e.mod1;
    return p;
  endfunction

  function automatic string sm_label(int c, int seq);
    plan_t p = plan[c][seq];
    string scheme = p.scheme == 0 ? "single port" : p.scheme == 1 ? "SFBC" : p.scheme == 2 ? "closed loop" :
        "open loop";
    return $sformatf("carrier %0d subframe %0d: %s, %0d ports, %0d layers, PMI %0d, MOD0 %0d, MOD1 %0d", c, seq,
                     scheme, p.ports, p.layers, p.pmi, p.mod0, p.mod1);
  endfunction

  // carrier 1 takes the list from its middle on, with the modulations turned
  task automatic sm_plans(sm_entry_t list[$], bit random_third = 1);
    for (int c = 0; c < NC; c++) begin
      plan[c].push_back(idle_plan(list[0].ports));
      for (int i = 0; i < list.size(); i++) begin
        sm_entry_t e = list[(i + c * (list.size() / 2)) % list.size()];
        e.mod0 = (e.mod0 + c) % 4;
        if (e.layers > 1) e.mod1 = (e.mod1 + c) % 4;
        plan[c].push_back(sm_plan(e, random_third && i == 2 ? random_rbs() : all_rbs()));
      end
    end
  endtask

  task automatic sm_run(int profile, real snr, int cell_id, int sf0);
    for (int c = 0; c < NC; c++) begin
      open_transmitter(c, cell_id + 7 * c, sf0, profile, profile == CHANNEL_MULTIPATH ? 5.0 : 0.0,
                       snr >= NO_NOISE ? 0.0 : 300.0 - 200.0 * c, 0.0, snr);
      if (sm_check_points) sm_record(c);
      for (int s = 1; s < plan[c].size(); s++) $display("plan: %s", sm_label(c, s));
    end
    initialize();
    for (int c = 0; c < NC; c++) begin
      automatic int cc = c;
      fork
        traffic(cc, plan[cc].size() - 1);
        watch_lanes(cc, 1, plan[cc].size() - 1);
      join_none
    end
    wait fork;
    for (int c = 0; c < NC; c++) begin
      check_counters(c, 0, 0, 0, 0);
      check_lanes(c, 1, "after the run");
    end
  endtask

  // the plan subframe of a carrier's subframe number, the latest one with that number that the driver has begun
  function automatic int sm_seq_of(int c, int sf);
    int now = int'(drv_position(c) / spsf);
    return now - (now + first_sf[c] - sf + 10) % 10;
  endfunction

  // closed loop; on four ports the PMIs of the small build are those whose
  // effective channel over the two-antenna unitary channel is well conditioned
  task automatic test_mmse_closed(int ports);
    sm_entry_t list[$];
    if (ports == 2) begin
      list = {sm(2, 2, 1, 0, 0, 0), sm(2, 2, 1, 1, 1, 0), sm(2, 2, 1, 2, 2, 0), sm(2, 2, 1, 3, 3, 0),
              sm(2, 2, 2, 0, 1, 3), sm(2, 2, 2, 1, 2, 0)};
    end else if (MAX_LAYERS == 2) begin
      list = {sm(4, 2, 1, 0, 3, 0), sm(4, 2, 1, 9, 0, 0), sm(4, 2, 1, 13, 1, 0), sm(4, 2, 2, 0, 2, 1),
              sm(4, 2, 2, 10, 0, 3), sm(4, 2, 2, 15, 3, 2)};
    end else begin
      list = {sm(4, 2, 1, 5, 3, 0), sm(4, 2, 2, 9, 0, 2), sm(4, 2, 3, 6, 1, 3), sm(4, 2, 4, 14, 2, 0),
              sm(4, 2, 4, 0, 3, 1), sm(4, 2, 3, 11, 0, 2)};
    end
    sm_plans(list);
    if (NC > 1)
      for (int s = 1; s < plan[1].size(); s++)
        if (plan[1][s].ports == 4) plan[1][s].pmi = (plan[1][s].pmi + 7) % 16;
    sm_run(CHANNEL_UNITARY, MMSE_SNR_DB, 31, 2);
  endtask

  task automatic test_mmse_open();
    sm_entry_t list[$];
    list = {sm(2, 3, 2, 0, 0, 2), sm(2, 3, 2, 0, 3, 1), sm(4, 3, 2, 0, 1, 0)};
    if (MAX_LAYERS >= 4) begin
      list.push_back(sm(4, 3, 3, 0, 2, 3));
      list.push_back(sm(4, 3, 4, 0, 3, 0));
      list.push_back(sm(4, 3, 4, 0, 0, 1));
    end else begin
      list.push_back(sm(4, 3, 2, 0, 2, 3));
    end
    sm_plans(list);
    sm_run(CHANNEL_UNITARY, MMSE_SNR_DB, 95, 6);
  endtask

  // Signs are checked where the receive antennas outnumber the layers. With
  // as many layers as antennas the MMSE diversity order is one, and a fading
  // channel gives sign errors at any SNR, so only the model comparison holds.
  task automatic test_mmse_multipath();
    sm_entry_t list[$];
    list = {sm(2, 2, 1, 2, 2, 0), sm(2, 2, 2, 1, 1, 0), sm(2, 3, 2, 0, 0, 1), sm(4, 2, 2, 12, 1, 2)};
    if (MAX_LAYERS >= 4) begin
      list.push_back(sm(4, 2, 3, 7, 2, 1));
      list.push_back(sm(4, 3, 4, 0, 1, 0));
    end
    sm_plans(list);
    for (int c = 0; c < NC; c++)
      for (int s = 1; s < plan[c].size(); s++) plan[c][s].check_signs = plan[c][s].layers < NA;
    sm_run(CHANNEL_MULTIPATH, 40.0, 140, 3);
  endtask

  // change of port count and scheme at every subframe boundary under traffic,
  // from transmit diversity to spatial multiplexing and back. The receive path
  // is built for 20 MHz only, so the bandwidth stays.
  task automatic test_mmse_port_change();
    sm_entry_t list[$];
    int wide = MAX_LAYERS >= 4 ? 4 : 2;
    list = {sm(1, 0, 1, 0, 0, 0), sm(2, 1, 1, 0, 1, 0), sm(2, 2, 2, 1, 2, 3), sm(4, 1, 1, 0, 3, 0),
            sm(4, 3, wide, 0, 1, 0), sm(2, 1, 1, 0, 0, 0), sm(4, 2, wide - 1, 13, 2, 1), sm(1, 0, 1, 0, 1, 0)};
    sm_plans(list);
    sm_run(CHANNEL_UNITARY, MMSE_SNR_DB, 58, 7);
  endtask

  // rank-deficient channel

  bit sm_watch_rank = 0;
  int sm_rank_res[int];
  real sm_rank_second[int];
  real sm_rank_beta[int];
  real sm_rank_worst[int];
  longint sm_llr_sum[int];
  longint sm_llr_count[int];
  longint sm_llr_full[int];

  // second-largest layer SINR and the sum of the biases of every RE
`ifdef MQR_MONITORS
  always @(posedge clk) begin
    logic [`MQR_TAG_W-1:0] tag;
    int seq, key;
    real first, second, beta, sinr;
    if (sm_watch_rank)
      for (int c = 0; c < NC; c++)
        if (dut.u_rx.eq_valid[c] && dut.u_rx.eq_ready[c] && !dut.u_rx.eq_eos[c]) begin
          tag = dut.u_rx.eq_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
          seq = sm_seq_of(c, int'(`MQR_TAG_SF(tag)));
          key = c * 16 + seq;
          first = 0.0;
          second = 0.0;
          beta = 0.0;
          if (seq >= plan[c].size()) begin
            fail($sformatf("carrier %0d: equalized RE of subframe %0d outside the plan", c, seq));
            continue;
          end
          for (int l = 0; l < plan[c][seq].layers; l++) begin
            sinr = real'(dut.u_rx.eq_sinr[(c*MAX_LAYERS+l)*`MQR_SINR_W+:`MQR_SINR_W]) / real'(1 << `MQR_SINR_FRAC);
            beta += sinr / (1.0 + sinr);
            if (sinr > first) begin
              second = first;
              first = sinr;
            end else if (sinr > second) begin
              second = sinr;
            end
          end
          if (!sm_rank_res.exists(key)) begin
            sm_rank_res[key] = 0;
            sm_rank_second[key] = 0.0;
            sm_rank_beta[key] = 0.0;
            sm_rank_worst[key] = 0.0;
          end
          sm_rank_res[key]++;
          sm_rank_second[key] += second;
          sm_rank_beta[key] += beta;
          if (second > sm_rank_worst[key]) sm_rank_worst[key] = second;
        end
  end
`endif

  // LLR magnitudes per subframe, and how many reach the limit of 127
  always @(posedge clk) begin
    int c, key, llr;
    if (sm_watch_rank && m_axis_llr_tvalid && m_axis_llr_tready) begin
      c = m_axis_llr_tuser[`MQR_LLR_USER_CARRIER_LSB];
      key = c * 16 + sm_seq_of(c, int'(m_axis_llr_tuser[`MQR_LLR_USER_SF_LSB+:4]));
      if (!sm_llr_sum.exists(key)) begin
        sm_llr_sum[key] = 0;
        sm_llr_count[key] = 0;
        sm_llr_full[key] = 0;
      end
      for (int i = 0; i < 8; i++)
        if (m_axis_llr_tkeep[i]) begin
          llr = $signed(m_axis_llr_tdata[8*i+:8]);
          if (llr < 0) llr = -llr;
          sm_llr_sum[key] += llr;
          sm_llr_count[key]++;
          if (llr == 127) sm_llr_full[key]++;
        end
    end
  end

  // Every receive antenna sees the same port gains, so the channel has rank
  // one. With the exact channel the biases SINR/(1 + SINR) of an RE add up to
  // less than one, so at most one layer has an SINR above one. The estimated
  // channel adds a second direction of about the noise power, which lifts the
  // weaker layers to a few units, and a full-rank channel at this SNR would
  // give every layer an SINR of 1000 or more. The mean second-largest SINR of
  // two ports must therefore stay 20 dB below the SNR, and the mean bias sum must
  // reach 0.5, so the one direction of the channel is kept. Subframe 1 is a
  // one-layer reference of the same modulation on two ports. Every port sends
  // at its own CRS EPRE, so the layers of four ports carry twice the power of
  // those of two, and both limits of a four-port subframe are twice as high.
  task automatic test_mmse_rank_one();
    sm_entry_t list[$];
    real reference[NC];
    list = {sm(2, 2, 1, 1, 0, 0), sm(2, 2, 2, 0, 0, 0), sm(2, 3, 2, 0, 0, 0), sm(4, 2, 2, 12, 0, 0),
            sm(4, 2, 2, 1, 0, 0), sm(2, 2, 2, 1, 3, 2)};
    if (MAX_LAYERS >= 4) begin
      list.push_back(sm(4, 2, 4, 0, 0, 0));
      list.push_back(sm(4, 3, 3, 0, 0, 0));
    end
    for (int c = 0; c < NC; c++) begin
      plan[c].push_back(idle_plan(2));
      foreach (list[i]) plan[c].push_back(sm_plan(list[i], all_rbs()));
      for (int s = 2; s < plan[c].size(); s++) plan[c][s].check_signs = 0;
    end
    sm_watch_rank = 1;
`ifndef MQR_MONITORS
    fail("layer SINRs are read inside the receiver and were not checked without MQR_MONITORS");
`endif
    sm_run(CHANNEL_RANK_ONE, MMSE_SNR_DB, 203, 1);
    for (int c = 0; c < NC; c++) begin
      int key = c * 16 + 1;
      if (!sm_llr_count.exists(key) || sm_llr_count[key] == 0) begin
        fail($sformatf("carrier %0d: no LLR of the one-layer reference subframe", c));
        continue;
      end
      reference[c] = real'(sm_llr_sum[key]) / sm_llr_count[key];
      for (int s = 1; s < plan[c].size(); s++) begin
        real mean_llr, mean_second;
        real power = real'(plan[c][s].ports) / 2.0;
        key = c * 16 + s;
        if (!sm_rank_res.exists(key) || !sm_llr_count.exists(key) || sm_llr_count[key] == 0) begin
          fail($sformatf("%s: no RE seen", sm_label(c, s)));
          continue;
        end
        mean_llr = real'(sm_llr_sum[key]) / sm_llr_count[key];
        mean_second = sm_rank_second[key] / sm_rank_res[key];
        $display("rank one: %s: %0d REs, second SINR %.3f worst %.3f, bias sum %.3f, |LLR| %.2f, %0d of %0d at 127",
                 sm_label(c, s), sm_rank_res[key], mean_second, sm_rank_worst[key],
                 sm_rank_beta[key] / sm_rank_res[key], mean_llr, sm_llr_full[key], sm_llr_count[key]);
        if (plan[c][s].layers < 2) continue;
        if (sm_rank_beta[key] / sm_rank_res[key] < 0.5)
          fail($sformatf("%s: mean bias sum %.3f, so the one direction of the channel is lost", sm_label(c, s),
                         sm_rank_beta[key] / sm_rank_res[key]));
        if (mean_second > RANK_ONE_SINR_LIMIT * power)
          fail($sformatf("%s: mean second-largest SINR %.3f over a rank-one channel, limit %.1f", sm_label(c, s),
                         mean_second, RANK_ONE_SINR_LIMIT * power));
        if (plan[c][s].mod0 == 0 && plan[c][s].mod1 == 0 && mean_llr > reference[c] / 4.0 * power)
          fail($sformatf("%s: mean |LLR| %.2f, limit %.2f of the one-layer reference %.2f", sm_label(c, s),
                         mean_llr, power / 4.0, reference[c]));
      end
    end
  endtask

  // noiseless flat channel: every layer of every RE against the transmitted point

  import "DPI-C" function void mqr_tx_dpi_free(input chandle tx);
  import "DPI-C" function int mqr_tx_dpi_record(input chandle tx, input int first_seq, input int last_seq);
  import "DPI-C" function void mqr_tx_dpi_window(input chandle tx, input int seq, input int sym, input longint first,
                                                 input int phase, input int freq, input int adv);
  import "DPI-C" function void mqr_tx_dpi_crs(input chandle tx, input int seq, input int sym, input int rx,
                                              input int port, input int m, input real re, input real im);
  import "DPI-C" function int mqr_tx_dpi_exact(input chandle tx, input int seq, input int cell_id, input int sf,
                                               input int nsym, input int ports, input int scheme, input int layers,
                                               input int pmi, input int pa, input int pb, input int gain_word,
                                               input real cfo_hz, input int frac, output real self_worst,
                                               output real crs_worst_db, output int crs_count);
  import "DPI-C" function int mqr_tx_dpi_exact_point(input chandle tx, input int seq, input int index,
                                                     input int layer, output real re, output real im);
  import "DPI-C" function int mqr_tx_dpi_got(input chandle tx, input int seq, input int index, input int layer,
                                             input int re, input int im);
  import "DPI-C" function int mqr_tx_dpi_got_of(input chandle tx, input int seq, input int index, input int layer,
                                                output int re, output int im);
  import "DPI-C" function void mqr_tx_dpi_level_of(input chandle tx, input int seq, output real rms,
                                                   output real peak);
  import "DPI-C" function int mqr_tx_dpi_run_to(input chandle tx, input int last_seq);

  // The exact computation runs the receiver's algorithms in double precision
  // from the samples the driver sent, through the windows and oscillator
  // phases that the design used. A point beyond 1 LSB fails only where the
  // exact computation lands within half an LSB of the transmitted point.
  localparam real EXACT_COVER_LSB = 0.5;
  localparam real EXACT_SELF_LIMIT_LSB = 1.0e-3;
  // The CRS REs of the design must lie this close to the exact ones, relative
  // to the mean RE power of their symbol. The limit checks the assumed window,
  // phase and gain, not the precision: a window one sample off or a phase
  // ramp of 10^-3 rad over the subframe lands far below it, while the
  // rounding of a chain with 16-bit derotated samples stays above 70 dB at
  // the input levels of these tests.
  localparam real EXACT_CRS_LIMIT_DB = 60.0;

  bit sm_check_points = 0;
  int sm_points_checked[int];
  real sm_points_worst[int];
  int sm_points_over[int];
  real sm_symbol_worst[int];
  string sm_worst_point[int];
  real sm_point_worst = 0.0;
  int sm_points_uncovered[int];
  real sm_exact_worst[int];
  real sm_covered_worst[int];
  real sm_covered_worst_all = 0.0;
  int sm_uncovered_all = 0;
  bit sm_window_noted[int];

  function automatic real sm_norm(int modulation);
    case (modulation)
      0: return $sqrt(2.0);
      1: return $sqrt(10.0);
      2: return $sqrt(42.0);
      default: return $sqrt(170.0);
    endcase
  endfunction

  function automatic real sm_max(real a, real b);
    return a > b ? a : b;
  endfunction

  function automatic real sm_distance(real a, real b);
    return a > b ? a - b : b - a;
  endfunction

  function automatic real sm_pow2(int e);
    real v = 1.0;
    for (int i = 0; i < (e < 0 ? -e : e); i++) v = e < 0 ? v / 2.0 : v * 2.0;
    return v;
  endfunction

  function automatic int sm_useful_start(int sym);
    int starts[14] = '{0, 2208, 4400, 6592, 8784, 10976, 13168, 15360, 17568, 19760, 21952, 24144, 26336, 28528};
    return starts[sym % 14] + (sym % 7 == 0 ? 160 : 144);
  endfunction

  task automatic sm_record(int c);
    if (mqr_tx_dpi_record(tx[c], 1, plan[c].size() - 1) != 0)
      fail($sformatf("carrier %0d: the samples of %0d subframes cannot be kept for the exact computation", c,
                     plan[c].size() - 1));
  endtask

`ifdef MQR_MONITORS
  // the window of a symbol as its tag and the tracking reference give it
  function automatic void sm_note_window(int c, int seq, logic [`MQR_TAG_W-1:0] tag);
    int sym = int'(`MQR_TAG_SYM(tag));
    int sf = int'(`MQR_TAG_SF(tag));
    int key = (c * 16 + seq) * 16 + sym;
    int adv = int'($signed(`MQR_TAG_ADV(tag)));
    int step = 16 >> int'(`MQR_TAG_NSIZE(tag));
    longint first = longint'(seq) * spsf + sm_useful_start(sym) - adv;
    int stamp;
    longint stamp_first;
    if (sm_window_noted.exists(key)) return;
    sm_window_noted[key] = 1;
    if (!dut.u_rx.u_monitors.ref_window_valid[c][sf*16+sym]) begin
      fail($sformatf("carrier %0d subframe %0d symbol %0d: no window of the tracking reference", c, seq, sym));
      return;
    end
    stamp = dut.u_rx.u_monitors.ref_window_stamp[c][sf*16+sym];
    stamp_first = drv_resync_index(c) + longint'(stamp[28:19]) * 307200 + longint'(stamp[18:0]);
    if (stamp_first != first)
      fail($sformatf("carrier %0d subframe %0d symbol %0d: window at sample %0d, its tag gives %0d", c, seq, sym,
                     stamp_first, first));
    mqr_tx_dpi_window(tx[c], seq, sym, first, int'(dut.u_rx.u_monitors.ref_window_phase[c][sf*16+sym]),
                      dut.u_rx.u_monitors.ref_window_freq[c][sf*16+sym] * step, adv);
  endfunction

  // CRS REs after the ramp removal, in units of the 16-bit input
  always @(posedge clk) begin
    logic [`MQR_TAG_W-1:0] tag;
    int c, seq;
    real scale;
    if (sm_check_points && dut.u_rx.crs_valid) begin
      tag = dut.u_rx.crs_tag;
      c = int'(`MQR_TAG_CARRIER(tag));
      seq = sm_seq_of(c, int'(`MQR_TAG_SF(tag)));
      if (sm_points_checked.exists(c * 16 + seq)) begin
        sm_note_window(c, seq, tag);
        scale = sm_pow2(int'($signed(`MQR_TAG_EXP(tag))) - `MQR_FFT_BIN_FRAC);
        mqr_tx_dpi_crs(tx[c], seq, int'(`MQR_TAG_SYM(tag)), int'(`MQR_TAG_ANT(tag)), int'(dut.u_rx.crs_port),
                       int'(dut.u_rx.crs_idx), real'($signed(dut.u_rx.crs_data[`MQR_EST_W-1:0])) * scale,
                       real'($signed(dut.u_rx.crs_data[2*`MQR_EST_W-1:`MQR_EST_W])) * scale);
      end
    end
  end

  always @(posedge clk) begin
    logic [`MQR_TAG_W-1:0] tag;
    int seq, sym, sc, key, index, group_sym, group_sc, layers, bits, nbits, base, q, layer_bits;
    real got_i, got_q, want_i, want_q, error;
    if (sm_check_points)
      for (int c = 0; c < NC; c++)
        if (dut.u_rx.eq_valid[c] && dut.u_rx.eq_ready[c] && !dut.u_rx.eq_eos[c]) begin
          tag = dut.u_rx.eq_tag[c*`MQR_TAG_W+:`MQR_TAG_W];
          seq = sm_seq_of(c, int'(`MQR_TAG_SF(tag)));
          sym = int'(`MQR_TAG_SYM(tag));
          sc = int'(dut.u_rx.eq_sc[c*`MQR_SC_W+:`MQR_SC_W]);
          key = c * 16 + seq;
          if (!sm_points_checked.exists(key)) begin
            fail($sformatf("carrier %0d: equalized RE of subframe %0d outside the plan", c, seq));
            continue;
          end
          sm_note_window(c, seq, tag);
          index = sm_points_checked[key];
          if (mqr_tx_dpi_group(tx[c], seq, index, group_sym, group_sc, layers, bits, nbits) != 0) begin
            fail($sformatf("carrier %0d: equalized point of subframe %0d beyond its %0d REs", c, seq, index));
          end else begin
            if (group_sym != sym || group_sc != sc)
              fail($sformatf("%s: RE %0d is symbol %0d subcarrier %0d, expected symbol %0d subcarrier %0d",
                             sm_label(c, seq), index, sym, sc, group_sym, group_sc));
            for (int l = 0; l < MAX_LAYERS; l++) begin
              base = (c * MAX_LAYERS + l) * 2 * `MQR_EQ_W;
              got_i = real'($signed(dut.u_rx.eq_sym[base+:`MQR_EQ_W]));
              got_q = real'($signed(dut.u_rx.eq_sym[base+`MQR_EQ_W+:`MQR_EQ_W]));
              want_i = 0.0;
              want_q = 0.0;
              if (l < layers) begin
                q = ((nbits >> (4 * l)) & 'hF) / 2;
                layer_bits = (bits >> (8 * l)) & 'hFF;
                want_i = gray_level(layer_bits, q, 0) / sm_norm(q - 1) * flat_lsb;
                want_q = gray_level(layer_bits, q, 1) / sm_norm(q - 1) * flat_lsb;
                void'(mqr_tx_dpi_got(tx[c], seq, index, l, int'(got_i), int'(got_q)));
              end
              error = got_i > want_i ? got_i - want_i : want_i - got_i;
              if (got_q - want_q > error) error = got_q - want_q;
              if (want_q - got_q > error) error = want_q - got_q;
              if (error > sm_points_worst[key]) begin
                sm_points_worst[key] = error;
                sm_worst_point[key] = $sformatf("symbol %0d subcarrier %0d layer %0d, got (%.0f, %.0f), expected (%.2f, %.2f)",
                                                sym, sc, l, got_i, got_q, want_i, want_q);
              end
              if (!sm_symbol_worst.exists(key * 16 + sym) || error > sm_symbol_worst[key * 16 + sym])
                sm_symbol_worst[key * 16 + sym] = error;
              if (error > sm_point_worst) sm_point_worst = error;
              // a layer the RE does not carry must be 0, which no rounding excuses
              if (l >= layers && error != 0.0)
                fail($sformatf("%s: symbol %0d subcarrier %0d layer %0d of %0d: got (%.0f, %.0f)", sm_label(c, seq),
                               sym, sc, l, layers, got_i, got_q));
            end
          end
          sm_points_checked[key] = index + 1;
        end
  end
`endif

  // every layer point of a subframe under the rule, once the run is over
  task automatic sm_judge(int c, int seq);
    int key = c * 16 + seq;
    plan_t p = plan[c][seq];
    int groups = mqr_tx_dpi_groups(tx[c], seq);
    int status, crs_count, covered = 0, uncovered = 0, over = 0, above = 0;
    real self_worst, crs_db, exact_worst = 0.0, covered_worst = 0.0, own_worst = 0.0;
    if (dc_shift != 0) fail("the exact computation has no DC removal, so DC_SHIFT must be 0");
    status = mqr_tx_dpi_exact(tx[c], seq, cell_id_of[c], (first_sf[c] + seq) % 10, p.nsym > 0 ? p.nsym : 14,
                              p.ports, p.scheme, p.layers, p.pmi, p.pa, p.pb, gain_word, cfo_hz[c], `MQR_EQ_FRAC,
                              self_worst, crs_db, crs_count);
    if (status != 0) begin
      fail($sformatf("%s: no exact computation (%0d): a window or samples are missing", sm_label(c, seq), status));
      return;
    end
    if (self_worst > EXACT_SELF_LIMIT_LSB)
      fail($sformatf("%s: the exact computation of the unrounded samples lands %.2e LSB off, limit %.0e", sm_label(
                     c, seq), self_worst, EXACT_SELF_LIMIT_LSB));
    if (crs_count == 0) fail($sformatf("%s: no CRS RE compared with the exact computation", sm_label(c, seq)));
    else if (crs_db < EXACT_CRS_LIMIT_DB)
      fail($sformatf("%s: CRS REs %.1f dB from the exact computation, limit %.1f dB, so its window or phase is not the design's",
                     sm_label(c, seq), crs_db, EXACT_CRS_LIMIT_DB));
    for (int index = 0; index < groups; index++) begin
      int sym, sc, layers, bits, nbits;
      void'(mqr_tx_dpi_group(tx[c], seq, index, sym, sc, layers, bits, nbits));
      for (int l = 0; l < layers; l++) begin
        int got_i, got_q;
        int q = ((nbits >> (4 * l)) & 'hF) / 2;
        int layer_bits = (bits >> (8 * l)) & 'hFF;
        real want_i = gray_level(layer_bits, q, 0) / sm_norm(q - 1) * flat_lsb;
        real want_q = gray_level(layer_bits, q, 1) / sm_norm(q - 1) * flat_lsb;
        real exact_i, exact_q, error, distance, own;
        if (mqr_tx_dpi_got_of(tx[c], seq, index, l, got_i, got_q) != 0 ||
            mqr_tx_dpi_exact_point(tx[c], seq, index, l, exact_i, exact_q) != 0) begin
          fail($sformatf("%s: RE %0d layer %0d has no point to judge", sm_label(c, seq), index, l));
          continue;
        end
        exact_i *= flat_lsb;
        exact_q *= flat_lsb;
        error = sm_max(sm_distance(real'(got_i), want_i), sm_distance(real'(got_q), want_q));
        distance = sm_max(sm_distance(exact_i, want_i), sm_distance(exact_q, want_q));
        own = sm_max(sm_distance(real'(got_i), exact_i), sm_distance(real'(got_q), exact_q));
        if (distance > exact_worst) exact_worst = distance;
        if (own > own_worst) own_worst = own;
        if (distance < EXACT_COVER_LSB) begin
          covered++;
          if (error > covered_worst) covered_worst = error;
          if (error > 1.0) begin
            over++;
            fail($sformatf("%s: symbol %0d subcarrier %0d layer %0d: got (%0d, %0d), expected (%.2f, %.2f), %.3f LSB off, exact computation %.3f LSB off",
                           sm_label(c, seq), sym, sc, l, got_i, got_q, want_i, want_q, error, distance));
          end
        end else begin
          uncovered++;
          if (error > 1.0) begin
            above++;
            $display("equalized points: %s: symbol %0d subcarrier %0d layer %0d not covered by the rule: %.3f LSB off, exact computation %.3f LSB off",
                     sm_label(c, seq), sym, sc, l, error, distance);
          end
        end
      end
    end
    sm_points_over[key] = over;
    sm_points_uncovered[key] = uncovered;
    sm_exact_worst[key] = exact_worst;
    sm_covered_worst[key] = covered_worst;
    if (covered_worst > sm_covered_worst_all) sm_covered_worst_all = covered_worst;
    sm_uncovered_all += uncovered;
    $display("exact computation: %s: self check %.1e LSB, CRS REs %.1f dB from exact over %0d REs, worst exact distance %.3f LSB",
             sm_label(c, seq), self_worst, crs_db, crs_count, exact_worst);
    $display("equalized points: %s: worst error %.3f LSB over %0d covered points, %0d over 1 LSB; %0d points not covered by the rule, %0d of them over 1 LSB; %.3f LSB from the exact computation at worst",
             sm_label(c, seq), covered_worst, covered, over, uncovered, above, own_worst);
  endtask

  task automatic test_mmse_flat_points();
    sm_entry_t list[$];
    list = {sm(2, 2, 1, 0, 0, 0), sm(2, 2, 1, 3, 3, 0), sm(2, 2, 2, 0, 1, 2), sm(2, 2, 2, 1, 3, 0),
            sm(2, 3, 2, 0, 2, 3), sm(4, 2, 1, 9, 1, 0), sm(4, 2, 2, 10, 2, 3), sm(4, 3, 2, 0, 0, 1)};
    if (MAX_LAYERS >= 4)
      list = {sm(2, 2, 2, 1, 3, 0), sm(2, 3, 2, 0, 2, 3), sm(4, 2, 1, 9, 1, 0), sm(4, 2, 2, 10, 2, 3),
              sm(4, 2, 3, 6, 3, 1), sm(4, 2, 4, 14, 1, 3), sm(4, 3, 3, 0, 3, 2), sm(4, 3, 4, 0, 2, 0)};
    sm_plans(list, 0);
    for (int c = 0; c < NC; c++)
      for (int s = 0; s < plan[c].size(); s++) begin
        sm_points_checked[c * 16 + s] = 0;
        sm_points_worst[c * 16 + s] = 0.0;
      end
    sm_check_points = 1;
`ifndef MQR_MONITORS
    fail("equalized points are read inside the receiver and were not checked without MQR_MONITORS");
`endif
    sm_run(CHANNEL_UNITARY, NO_NOISE, 0, 9);
    for (int c = 0; c < NC; c++)
      for (int s = 1; s < plan[c].size(); s++) begin
        int key = c * 16 + s;
        int groups = mqr_tx_dpi_groups(tx[c], s);
        sm_judge(c, s);
        $display("equalized points: %s: %0d of %0d REs checked, worst error %.3f LSB", sm_label(c, s),
                 sm_points_checked[key], groups, sm_points_worst[key]);
        if (sm_points_checked[key] != groups)
          fail($sformatf("%s: %0d REs equalized, %0d transmitted", sm_label(c, s), sm_points_checked[key], groups));
      end
    $display("equalized points: worst error %.3f LSB over every layer", sm_point_worst);
  endtask

  // Both carriers aligned, four layers of 256QAM on four ports, and the sink
  // dropping ready on 10% of cycles. The limit is checked again in the report.
  task automatic test_mmse_latency();
    sm_entry_t list[$];
    longint worst = 0;
    int worst_c = 0;
    int worst_seq = 0;
    list = {sm(4, 2, 4, 0, 3, 3), sm(4, 2, 4, 14, 3, 3), sm(4, 3, 4, 0, 3, 3), sm(4, 2, 4, 6, 3, 3)};
    decoder.drop_percent = 10;
    sm_plans(list, 0);
    for (int c = 0; c < NC; c++)
      for (int s = 1; s < plan[c].size(); s++) begin
        plan[c][s].mod0 = 3;
        plan[c][s].mod1 = 3;
      end
    latency_trace = 1;
    trace_start = cycle + 1;
    sm_run(CHANNEL_UNITARY, MMSE_SNR_DB, 17, 4);
    for (int c = 0; c < NC; c++) begin
      if (decoder.completed[c].size() != plan[c].size() - 1)
        fail($sformatf("carrier %0d: %0d subframes completed, expected %0d", c, decoder.completed[c].size(),
                       plan[c].size() - 1));
      for (int i = 0; i < decoder.completed[c].size(); i++) begin
        int seq = decoder.completed[c][i];
        longint latency = decoder.last_llr_cycle[c][seq] - drv_last_sample(c, seq);
        $display("latency: %s: last LLR %0d cycles after the last input sample", sm_label(c, seq), latency);
        if (latency > worst) begin
          worst = latency;
          worst_c = c;
          worst_seq = seq;
        end
        if (latency > LATENCY_LIMIT)
          fail($sformatf("%s: latency %0d cycles, limit %0d", sm_label(c, seq), latency, LATENCY_LIMIT));
      end
    end
    $display("latency: worst %0d cycles, limit %0d", worst, LATENCY_LIMIT);
    if (worst_seq > 0) latency_breakdown(worst_c, worst_seq);
  endtask

  task automatic run_mmse(string name);
    string base = name.substr(0, 4) == "large" ? name.substr(6, name.len() - 1) : name;
    if (name.substr(0, 4) == "large" && NC != 2) begin
      fail($sformatf("%s runs on the large build only", name));
      return;
    end
    case (base)
      "mmse_cl2": test_mmse_closed(2);
      "mmse_cl4": test_mmse_closed(4);
      "mmse_ol": test_mmse_open();
      "mmse_multipath": test_mmse_multipath();
      "mmse_port_change": test_mmse_port_change();
      "mmse_rank_one": test_mmse_rank_one();
      "mmse_flat_points": begin
        for (int m = 0; m < 4; m++) ber_limit[m] = 0.0;
        test_mmse_flat_points();
      end
      "mmse_latency": test_mmse_latency();
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
