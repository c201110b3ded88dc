  // equalized points of a noiseless flat channel against the transmitted ones
  typedef struct {
    int seq;
    int sym;
    int sc;
    real i;
    real q;
  } flat_point_t;

  bit check_points = 0;
  // the 1 LSB limit holds on a flat channel; elsewhere the points are measured and printed
  bit points_judged = 1;
  flat_point_t flat_expected[$];
  int flat_backoff_of[int];
  string flat_label[int];
  real flat_sf_worst[int];
  int flat_sf_points[int];
  real flat_symbol_worst[int];
  int points_checked = 0;
  real point_worst = 0.0;
  real flat_lsb = real'(1 << `MQR_EQ_FRAC);

  function automatic real gray_level(int bits, int q, int offset);
    int u[4];
    int magnitude = 1;
    for (int j = 0; j < q; j++) u[j] = ((bits >> (2 * j + offset)) & 1) ? -1 : 1;
    for (int j = q - 1; j >= 1; j--) magnitude = (1 << (q - j)) - u[j] * magnitude;
    return real'(u[0] * magnitude);
  endfunction

  function automatic void expect_points(chandle handle, int seq, int modulation, int nsym = 14);
    real norm;
    int q = modulation + 1;
    int groups = mqr_tx_dpi_groups(handle, seq);
    case (modulation)
      0: norm = $sqrt(2.0);
      1: norm = $sqrt(10.0);
      2: norm = $sqrt(42.0);
      default: norm = $sqrt(170.0);
    endcase
    for (int index = 0; index < groups; index++) begin
      flat_point_t point;
      int layers, bits, nbits;
      void'(mqr_tx_dpi_group(handle, seq, index, point.sym, point.sc, layers, bits, nbits));
      if (point.sym >= nsym) continue;
      point.seq = seq;
      point.i = gray_level(bits & 'hFF, q, 0) / norm * flat_lsb;
      point.q = gray_level(bits & 'hFF, q, 1) / norm * flat_lsb;
      flat_expected.push_back(point);
    end
    flat_sf_worst[seq] = 0.0;
    flat_sf_points[seq] = 0;
  endfunction

  // the window backoff of a subframe is written with its descriptor, after the previous boundary read it
  task automatic flat_set_backoff(int c, int seq);
    if (check_points && c == 0 && flat_backoff_of.exists(seq))
      reg_write(carrier_base(c) + REG_BACKOFF, flat_backoff_of[seq]);
  endtask

`ifdef MQR_MONITORS
  always @(posedge clk) begin
    if (check_points && dut.u_rx.eq_valid[0] && dut.u_rx.eq_ready[0] && !dut.u_rx.eq_eos[0]) begin
      real got_i, got_q, error_i, error_q, error;
      int sym, sc, key;
      flat_point_t point;
      sym = int'(dut.u_rx.eq_tag[`MQR_TAG_SYM_LSB+:`MQR_SYM_W]);
      sc = int'(dut.u_rx.eq_sc[`MQR_SC_W-1:0]);
      got_i = real'($signed(dut.u_rx.eq_sym[`MQR_EQ_W-1:0]));
      got_q = real'($signed(dut.u_rx.eq_sym[2*`MQR_EQ_W-1:`MQR_EQ_W]));
      if (flat_expected.size() == 0) begin
        fail("equalized point without a transmitted one");
      end else begin
        point = flat_expected.pop_front();
        key = point.seq * 16 + point.sym;
        if (sym != point.sym || sc != point.sc)
          fail($sformatf("equalized point %0d is symbol %0d subcarrier %0d, expected symbol %0d subcarrier %0d",
                         points_checked + 1, sym, sc, point.sym, point.sc));
        error_i = got_i - point.i;
        error_q = got_q - point.q;
        if (error_i < 0) error_i = -error_i;
        if (error_q < 0) error_q = -error_q;
        error = error_i > error_q ? error_i : error_q;
        if (error > point_worst) point_worst = error;
        if (error > flat_sf_worst[point.seq]) flat_sf_worst[point.seq] = error;
        if (!flat_symbol_worst.exists(key) || error > flat_symbol_worst[key]) flat_symbol_worst[key] = error;
        flat_sf_points[point.seq]++;
        points_checked++;
        if (error > 1.0 && points_judged)
          fail($sformatf("point %0d (%s, symbol %0d, subcarrier %0d): got (%.0f, %.0f), expected (%.2f, %.2f)",
                         points_checked, flat_label[point.seq], sym, sc, got_i, got_q, point.i, point.q));
      end
    end
  end
`endif

  // every port count and modulation at a band edge, the backoff turning over the given four
  task automatic test_flat_points(int cell_id, int backoffs[4]);
    int port_counts[3] = '{1, 2, 4};
    plan[0].push_back(idle_plan(2));
    for (int p = 0; p < 3; p++)
      for (int m = 0; m < 4; m++) begin
        int seq = plan[0].size();
        int ports = port_counts[p];
        plan[0].push_back(sf_plan(ports, ports == 1 ? 0 : 1, m, all_rbs()));
        flat_backoff_of[seq] = backoffs[(p + m) % 4];
        flat_label[seq] = $sformatf("subframe %0d, %0d port%s, %s, backoff %0d", seq, ports, ports == 1 ? "" : "s",
                                    m == 0 ? "QPSK" : m == 1 ? "16QAM" : m == 2 ? "64QAM" : "256QAM",
                                    flat_backoff_of[seq]);
      end
    backoff = flat_backoff_of[1];
    open_transmitter(0, cell_id, 9, CHANNEL_FLAT, 0.0, 0.0, 0.0, NO_NOISE);
    initialize();
    traffic(0, plan[0].size() - 1);
    check_counters(0, 0, 0, 0, 0);
  endtask

  function automatic void report_flat_points();
    int symbols = 0;
    int symbols_over = 0;
`ifndef MQR_MONITORS
    fail("equalized points are read inside the receiver and were not checked without MQR_MONITORS");
`endif
    foreach (flat_sf_worst[seq])
      $display("equalized points: %s: %0d checked, worst error %.3f LSB", flat_label[seq], flat_sf_points[seq],
               flat_sf_worst[seq]);
    foreach (flat_symbol_worst[key]) begin
      symbols++;
      if (flat_symbol_worst[key] > 1.0) symbols_over++;
    end
    $display("equalized points: %0d checked in %0d symbols, %0d symbols over 1 LSB, worst error %.3f LSB",
             points_checked, symbols, symbols_over, point_worst);
    if (points_checked == 0) fail("no equalized point checked");
    if (flat_expected.size() != 0) fail($sformatf("%0d transmitted points never equalized", flat_expected.size()));
    foreach (flat_sf_points[seq])
      if (flat_sf_points[seq] == 0) fail($sformatf("no point checked in %s", flat_label[seq]));
  endfunction
