`include "mqr_defs.vh"

module tb;
  import mqr_tb_pkg::*;

`ifdef MQR_BUILD_LARGE
  localparam int NC = 2;
  localparam int NA = 4;
  localparam int MAX_LAYERS = 4;
`else
  localparam int NC = 1;
  localparam int NA = 2;
  localparam int MAX_LAYERS = 2;
`endif
  localparam int L = NC * NA;

  // clock and reset
  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // ports
  logic [L*32-1:0] s_axis_rx_tdata;
  logic [L-1:0] s_axis_rx_tvalid;
  logic [L-1:0] s_axis_rx_tready;
  logic [63:0] m_axis_llr_tdata;
  logic [7:0] m_axis_llr_tkeep;
  logic m_axis_llr_tlast;
  logic [`MQR_LLR_USER_W-1:0] m_axis_llr_tuser;
  logic m_axis_llr_tvalid;
  logic m_axis_llr_tready;
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic irq;

  // axil lines driven by the software model, or by the reset tests directly
  logic [11:0] sw_araddr;
  logic sw_arvalid;
  logic direct_read;
  logic [11:0] direct_araddr;
  logic direct_arvalid;
  logic direct_rready;
  logic sw_rready;
  assign s_axil_araddr = direct_read ? direct_araddr : sw_araddr;
  assign s_axil_arvalid = direct_read ? direct_arvalid : sw_arvalid;
  assign s_axil_rready = direct_read ? direct_rready : sw_rready;

  logic [11:0] sw_awaddr;
  logic sw_awvalid;
  logic [31:0] sw_wdata;
  logic [3:0] sw_wstrb;
  logic sw_wvalid;
  logic sw_bready;
  logic direct_write;
  logic [11:0] direct_awaddr;
  logic direct_awvalid;
  logic [31:0] direct_wdata;
  logic direct_wvalid;
  logic direct_bready;
  assign s_axil_awaddr = direct_write ? direct_awaddr : sw_awaddr;
  assign s_axil_awvalid = direct_write ? direct_awvalid : sw_awvalid;
  assign s_axil_wdata = direct_write ? direct_wdata : sw_wdata;
  assign s_axil_wstrb = direct_write ? 4'hF : sw_wstrb;
  assign s_axil_wvalid = direct_write ? direct_wvalid : sw_wvalid;
  assign s_axil_bready = direct_write ? direct_bready : sw_bready;

`ifdef MQR_BUILD_LARGE
  mqr_rx_large dut (
`else
  mqr_rx_small dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_rx_tdata(s_axis_rx_tdata),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .s_axis_rx_tready(s_axis_rx_tready),
      .m_axis_llr_tdata(m_axis_llr_tdata),
      .m_axis_llr_tkeep(m_axis_llr_tkeep),
      .m_axis_llr_tlast(m_axis_llr_tlast),
      .m_axis_llr_tuser(m_axis_llr_tuser),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq)
  );

`ifdef MQR_MONITORS
  bind mqr_rx mqr_monitors #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ANTENNAS(NUM_ANTENNAS),
      .MAX_LAYERS  (MAX_LAYERS)
  ) u_monitors (.*);

  bind mqr_sss_detect mqr_sss_monitor #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_sss_monitor (.*);

  bind mqr_rx mqr_coverage #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ANTENNAS(NUM_ANTENNAS),
      .MAX_LAYERS  (MAX_LAYERS)
  ) u_coverage (.*);
`endif

  // transceiver, one driver per carrier
  mqr_tb_rx_driver #(
      .CARRIER(0),
      .LANES  (NA)
  ) driver0 (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(s_axis_rx_tdata[0+:NA*32]),
      .tvalid(s_axis_rx_tvalid[0+:NA]),
      .tready(s_axis_rx_tready[0+:NA])
  );
`ifdef MQR_BUILD_LARGE
  mqr_tb_rx_driver #(
      .CARRIER(1),
      .LANES  (NA)
  ) driver1 (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(s_axis_rx_tdata[NA*32+:NA*32]),
      .tvalid(s_axis_rx_tvalid[NA+:NA]),
      .tready(s_axis_rx_tready[NA+:NA])
  );
`endif

  mqr_tb_axil software (
      .clk(clk),
      .rst_n(rst_n),
      .awaddr(sw_awaddr),
      .awprot(s_axil_awprot),
      .awvalid(sw_awvalid),
      .awready(s_axil_awready),
      .wdata(sw_wdata),
      .wstrb(sw_wstrb),
      .wvalid(sw_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(sw_bready),
      .araddr(sw_araddr),
      .arprot(s_axil_arprot),
      .arvalid(sw_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(sw_rready),
      .bus_bready(s_axil_bready),
      .bus_rready(s_axil_rready)
  );

  mqr_tb_llr_sink #(
      .CARRIERS(NC)
  ) decoder (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(m_axis_llr_tdata),
      .tkeep(m_axis_llr_tkeep),
      .tlast(m_axis_llr_tlast),
      .tuser(m_axis_llr_tuser),
      .tvalid(m_axis_llr_tvalid),
      .tready(m_axis_llr_tready)
  );

  // test state
  string test_name;
  longint budget;
  int seed;
  int errors;
  chandle tx[NC];
  plan_t plan[NC][$];
  int first_sf[NC];
  int cell_id_of[NC];
  int spsf = 30720;
  real cfo_hz[NC];
  real freq_init_hz[NC];
  bit cp_ext;
  int irq_events[32];
  int peak_seen[L];
  bit isr_enable = 1;
  bit check_signs_default = 1;
  bit check_latency = 1;
  longint stream_start = 0;
  bit early_stream = 1;
  bit search_alone = 0;
  real ber_limit[4];
  event search_done;

  // register settings of the software model
  int gain_word = 4096;
  int dc_shift = 0;
  int llr_scale = 16;
  int backoff = 16;
  int plan_pa = 4;
  int plan_pb = -1;
  int loop_gain = 'hFFFF;
  int slip_loop_gain = 'h4162;
  int search_threshold = 128;
  int stall_overrun_cycles = 300000;

`include "tests_flat.svh"

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $error("%s: cycle %0d: %s", test_name, cycle, what);
  endfunction

  // driver access by carrier number
  function automatic longint drv_position(int c);
`ifdef MQR_BUILD_LARGE
    if (c == 1) return driver1.position;
`endif
    return driver0.position;
  endfunction

  function automatic int drv_resyncs(int c);
`ifdef MQR_BUILD_LARGE
    if (c == 1) return driver1.resyncs;
`endif
    return driver0.resyncs;
  endfunction

  function automatic longint drv_resync_index(int c);
`ifdef MQR_BUILD_LARGE
    if (c == 1) return driver1.resync_index;
`endif
    return driver0.resync_index;
  endfunction

  function automatic void drv_allow_stall(int c, bit allow);
`ifdef MQR_BUILD_LARGE
    if (c == 1) driver1.allow_stall = allow;
    else
`endif
      driver0.allow_stall = allow;
  endfunction

  function automatic void drv_burst(int c, int samples);
`ifdef MQR_BUILD_LARGE
    if (c == 1) driver1.burst_left = samples;
    else
`endif
      driver0.burst_left = samples;
  endfunction

  function automatic void drv_stop(int c, longint last_index);
`ifdef MQR_BUILD_LARGE
    if (c == 1) driver1.stop_index = last_index;
    else
`endif
      driver0.stop_index = last_index;
  endfunction

  function automatic longint drv_last_sample(int c, int seq);
`ifdef MQR_BUILD_LARGE
    if (c == 1) return driver1.last_sample_cycle.exists(seq) ? driver1.last_sample_cycle[seq] : -1;
`endif
    return driver0.last_sample_cycle.exists(seq) ? driver0.last_sample_cycle[seq] : -1;
  endfunction

  function automatic int drv_errors(int c);
`ifdef MQR_BUILD_LARGE
    if (c == 1) return driver1.errors;
`endif
    return driver0.errors;
  endfunction

  function automatic void drv_start(int c, chandle handle, longint first_index);
`ifdef MQR_BUILD_LARGE
    if (c == 1) driver1.start(handle, first_index);
    else
`endif
      driver0.start(handle, first_index);
  endfunction

  // registers
  task automatic reg_write(int address, int data, int expect_resp = RESP_OKAY);
    int resp;
    software.write(address, data, resp);
    if (resp != expect_resp) fail($sformatf("write 0x%03x = 0x%08x answered %0d, expected %0d", address, data, resp,
                                            expect_resp));
  endtask

  task automatic reg_read(int address, output int data, input int expect_resp = RESP_OKAY);
    int resp;
    software.read(address, data, resp);
    if (resp != expect_resp) fail($sformatf("read 0x%03x answered %0d, expected %0d", address, resp, expect_resp));
  endtask

  task automatic wait_cycles(longint n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_position(int c, longint index);
    while (drv_position(c) < index) @(posedge clk);
  endtask

  // interrupt service: read, count and clear every pending source
  initial begin
    int pending;
    forever begin
      @(posedge clk);
      if (irq === 1'b1 && isr_enable && rst_n) begin
        wait_cycles(200 + $urandom_range(300));
        reg_read(REG_IRQ_PENDING, pending);
        for (int b = 0; b < 32; b++)
          if (pending[b]) begin
            irq_events[b]++;
            if (b == IRQ_SEARCH_DONE) ->search_done;
          end
        if (pending != 0) reg_write(REG_IRQ_STATUS, pending);
      end
    end
  end

  // the plan of a carrier, all of it given to the transmitter before streaming
  function automatic plan_t sf_plan(int ports, int scheme, int modulation, bit [99:0] rb, bit expect_out = 1);
    plan_t p;
    p.ports = ports;
    p.cfi = 2;
    p.scheme = scheme;
    p.layers = 1;
    p.mod0 = modulation;
    p.mod1 = 0;
    p.pmi = 0;
    p.pa = plan_pa;
    p.pb = plan_pb >= 0 ? plan_pb : (ports == 1 ? 0 : 1);
    p.rb = rb;
    p.push = 1;
    p.late = 0;
    p.expect_out = expect_out && (rb != 0);
    p.check_signs = check_signs_default;
    return p;
  endfunction

  function automatic plan_t idle_plan(int ports);
    plan_t p = sf_plan(ports, ports == 1 ? 0 : 1, 0, '0, 0);
    p.push = 0;
    return p;
  endfunction

  function automatic bit [99:0] all_rbs();
    return {100{1'b1}};
  endfunction

  function automatic bit [99:0] random_rbs();
    bit [99:0] rb;
    for (int i = 0; i < 100; i++) rb[i] = ($urandom_range(3) != 0);
    return rb;
  endfunction

  task automatic open_transmitter(int c, int cell_id, int sf0, int profile, real doppler, real cfo, real drift,
                                  real snr);
    tx[c] = mqr_tx_dpi_new(seed * 2 + c, 5, int'(cp_ext), cell_id, NA, sf0);
    if (tx[c] == null) fail("transmitter refused its set-up");
    mqr_tx_dpi_channel(tx[c], profile, doppler, cfo, drift, snr, 12.0);
    first_sf[c] = sf0;
    cell_id_of[c] = cell_id;
    cfo_hz[c] = cfo;
    freq_init_hz[c] = cfo;
    for (int s = 0; s < plan[c].size(); s++) begin
      plan_t p = plan[c][s];
      mqr_tx_dpi_control(tx[c], p.sparse_control);
      mqr_tx_dpi_level(tx[c], p.level_db);
      mqr_tx_dpi_pdsch_symbols(tx[c], p.nsym);
      if (mqr_tx_dpi_push(tx[c], p.ports, p.cfi, p.scheme, p.layers, p.mod0, p.mod1, p.pmi, p.pa, p.pb, p.rb[31:0],
                          p.rb[63:32], p.rb[95:64], {28'd0, p.rb[99:96]}) != s)
        fail($sformatf("transmitter refused subframe %0d: %s", s, mqr_tx_dpi_error(tx[c])));
    end
    spsf = mqr_tx_dpi_samples_per_subframe(tx[c]);
  endtask

  task automatic configure_carrier(int c, int cell_id);
    int base = carrier_base(c);
    reg_write(base + REG_CELL_CFG, cell_id | (int'(cp_ext) << 12) | (5 << 16));
    reg_write(base + REG_GAIN, gain_word);
    reg_write(base + REG_DC_SHIFT, dc_shift);
    reg_write(base + REG_LLR_SCALE, llr_scale);
    reg_write(base + REG_BACKOFF, backoff);
    reg_write(base + REG_LOOP_GAIN, loop_gain);
  endtask

  function automatic int freq_word(real hz);
    return int'(hz * 4294967296.0 / 30.72e6) & 'hFFFFFF;
  endfunction

  // drift in samples that the timing loop follows, from its reference in CRS
  // symbol 0 of the subframe after the acquisition subframe to its last
  // update in CRS symbol 11 of the last subframe
  function automatic real loop_drift(real ppm, int first_seq, int last_seq);
    return ppm * 1.0e-6 * (real'(last_seq - first_seq - 1) * real'(spsf) + 24128.0 * real'(spsf) / 30720.0);
  endfunction

  // input enable, then the frame offset from the first accepted sample
  task automatic enable_input(int c, output longint base_index);
    int resyncs_before = drv_resyncs(c);
    reg_write(carrier_base(c) + REG_CTRL, 1);
    for (int a = 0; a < NA; a++) peak_seen[c * NA + a] = 0;
    while (drv_resyncs(c) == resyncs_before) @(posedge clk);
    base_index = drv_resync_index(c);
    drv_allow_stall(c, 0);
    $display("carrier %0d: input enabled at cycle %0d, first sample %0d", c, cycle, base_index);
  endtask

  function automatic int frame_offset_of(int c, longint base_index);
    longint frame_start = ((10 - first_sf[c]) % 10) * longint'(spsf);
    longint offset = (frame_start - base_index) % FRAME_TS;
    if (offset < 0) offset += FRAME_TS;
    return int'(offset);
  endfunction

  task automatic push_descriptor(int c, int seq, bit refuse = 0);
    plan_t p = plan[c][seq];
    int base = carrier_base(c);
    int sf = (first_sf[c] + seq) % 10;
    int nsym = p.nsym > 0 ? p.nsym : (cp_ext ? 12 : 14);
    int cfg0 = sf | (nsym << 4) | (5 << 8) | (ports_code(p.ports) << 11) | (p.cfi << 13) | (p.scheme << 16) |
        ((p.layers - 1) << 18) | (p.mod0 << 20) | (p.mod1 << 22) | (p.pmi << 24) | (p.pa << 28);
    reg_write(base + REG_DESC_CFG0, cfg0);
    reg_write(base + REG_DESC_CFG1, p.pb);
    reg_write(base + REG_DESC_RB0, p.rb[31:0]);
    reg_write(base + REG_DESC_RB0 + 4, p.rb[63:32]);
    reg_write(base + REG_DESC_RB0 + 8, p.rb[95:64]);
    reg_write(base + REG_DESC_RB0 + 12, {28'd0, p.rb[99:96]});
    flat_set_backoff(c, seq);
    if (p.expect_out) begin
      int modulation[2];
      modulation[0] = p.mod0;
      modulation[1] = p.mod1;
      decoder.expect_subframe(c, tx[c], seq, modulation, p.check_signs, nsym);
      if (check_points && c == 0) expect_points(tx[c], seq, p.mod0, nsym);
    end
    reg_write(base + REG_DESC_PUSH, 1, refuse ? RESP_SLVERR : RESP_OKAY);
  endtask

  // start reception at the subframe after the current one, then push one subframe ahead
  task automatic receive(int c, int first_seq, int last_seq);
    int base = carrier_base(c);
    for (int seq = first_seq; seq <= last_seq; seq++) begin
      plan_t p = plan[c][seq];
      longint due = p.late ? longint'(seq) * spsf + spsf / 2 : longint'(seq - 1) * spsf + spsf / 2;
      wait_position(c, due);
      if (p.push) push_descriptor(c, seq);
      if (seq == first_seq) begin
        if (drv_position(c) >= longint'(seq) * spsf - 4096)
          fail($sformatf("receive enable for subframe %0d written too late", seq));
        reg_write(base + REG_CTRL, 3);
        $display("carrier %0d: receive enabled at cycle %0d, first subframe %0d", c, cycle, seq);
      end
    end
  endtask

  task automatic wait_drained(int c, longint limit);
    longint start = cycle;
    while (decoder.pending(c) != 0 && cycle - start < limit) @(posedge clk);
    if (decoder.pending(c) != 0)
      fail($sformatf("carrier %0d: %0d expected beats never arrived", c, decoder.pending(c)));
  endtask

  // STATUS every poll cycles until the carrier reads idle, at most a subframe
  task automatic wait_idle(int c, int poll, string what, output int status);
    longint start = cycle;
    do begin
      wait_cycles(poll);
      reg_read(carrier_base(c) + REG_STATUS, status);
    end while (!status[0] && cycle - start < SUBFRAME_CYCLES);
    if (!status[0]) fail({"carrier never became idle ", what});
  endtask

  task automatic bring_up(int c, output longint base_index);
    enable_input(c, base_index);
    reg_write(carrier_base(c) + REG_FRAME_OFFSET, frame_offset_of(c, base_index));
    reg_write(carrier_base(c) + REG_FREQ_INIT, freq_word(freq_init_hz[c]));
  endtask

  // a stream that began STREAM_LEAD ahead of subframe 1 is still in time for it
  function automatic int next_seq(int c);
    longint position = drv_position(c);
    int seq = int'(position / spsf) + 1;
    if (position % spsf > spsf * 6 / 10 && !(stream_start > 0 && position < spsf)) seq++;
    return seq;
  endfunction

  task automatic read_counter(int c, int offset, output int value);
    reg_read(carrier_base(c) + offset, value);
  endtask

  // reset values first, then the interrupt enables
  task automatic initialize();
    int value;
    int build = NC | (NA << 4) | (MAX_LAYERS << 8);
    reg_read(REG_BUILD, value);
    if (value != build) fail($sformatf("BUILD 0x%08x, expected 0x%08x", value, build));
    reg_read(REG_IRQ_STATUS, value);
    if (value != 0) fail($sformatf("IRQ_STATUS 0x%08x after reset", value));
    for (int c = 0; c < NC; c++) begin
      reg_read(carrier_base(c) + REG_STATUS, value);
      if (value != 1) fail($sformatf("carrier %0d STATUS 0x%08x after reset, expected 0x00000001", c, value));
      reg_read(carrier_base(c) + REG_CTRL, value);
      if (value != 0) fail($sformatf("carrier %0d CTRL 0x%08x after reset", c, value));
    end
    reg_write(REG_IRQ_ENABLE, 'h1F1F07);
  endtask

  // a carrier's whole run: bring-up, reception of the plan, drain of the sink
  task automatic traffic(int c, int last_seq);
    longint base_index;
    int start_seq;
    configure_carrier(c, cell_id_of[c]);
    bring_up(c, base_index);
    start_seq = next_seq(c);
    receive(c, start_seq, last_seq);
    wait_position(c, longint'(last_seq + 1) * spsf);
    wait_drained(c, 2 * SUBFRAME_CYCLES);
  endtask

  task automatic check_counters(int c, int refused, int late, int underrun_min, int no_context);
    int value;
    read_counter(c, REG_CNT_REFUSED, value);
    if (value != refused) fail($sformatf("carrier %0d CNT_REFUSED %0d, expected %0d", c, value, refused));
    read_counter(c, REG_CNT_LATE, value);
    if (value != late) fail($sformatf("carrier %0d CNT_LATE %0d, expected %0d", c, value, late));
    read_counter(c, REG_CNT_UNDERRUN, value);
    if (value < underrun_min)
      fail($sformatf("carrier %0d CNT_UNDERRUN %0d, expected at least %0d", c, value, underrun_min));
    read_counter(c, REG_CNT_NO_CONTEXT, value);
    if (value != no_context) fail($sformatf("carrier %0d CNT_NO_CONTEXT %0d, expected %0d", c, value, no_context));
  endtask

  // input FIFO peak and overflow count of a carrier's lanes
  // enabled tells that samples were accepted since the input enable was last set, so the peak is at least 1
  // and can only rise from the last reading
  task automatic check_lanes(int c, bit enabled, string when);
    int value;
    for (int a = 0; a < NA; a++) begin
      int lane = c * NA + a;
      int peak;
      reg_read(REG_LANE_STATUS + 4 * lane, value);
      peak = value[5:0];
      if (value[15:6] != 0) fail($sformatf("lane %0d %s: LANE_STATUS 0x%08x has reserved bits set", lane, when, value));
      if (value[31:16] != 0) fail($sformatf("lane %0d %s: %0d overflows at the nominal sample rate", lane, when,
                                            value[31:16]));
      if (!enabled) begin
        if (peak != 0) fail($sformatf("lane %0d %s: FIFO peak %0d with the input disabled", lane, when, peak));
      end else if (peak == 0 || peak > INPUT_FIFO_DEPTH) begin
        fail($sformatf("lane %0d %s: FIFO peak %0d after samples were accepted, expected 1 to %0d", lane, when, peak,
                       INPUT_FIFO_DEPTH));
      end else if (peak < peak_seen[lane]) begin
        fail($sformatf("lane %0d %s: FIFO peak fell from %0d to %0d with the input enabled", lane, when,
                       peak_seen[lane], peak));
      end
      peak_seen[lane] = enabled ? peak : 0;
    end
  endtask

  // the lanes once in every subframe of a carrier's run, while its input stays enabled
  task automatic watch_lanes(int c, int first_seq, int last_seq);
    for (int seq = first_seq; seq <= last_seq; seq++) begin
      wait_position(c, longint'(seq) * spsf + spsf / 4);
      check_lanes(c, 1, $sformatf("in subframe %0d", seq));
    end
  endtask

  // a carrier's run with its lanes watched. The two processes are children of
  // the calling test, which must wait for them with wait fork.
  task automatic start_carrier(int c, int watch_from, int last_seq);
    fork
      traffic(c, last_seq);
      watch_lanes(c, watch_from, last_seq);
    join_none
  endtask

  // counters of a clean run and the lanes with the input enabled
  task automatic check_carrier(int c, string when);
    check_counters(c, 0, 0, 0, 0);
    check_lanes(c, 1, when);
  endtask

  // the standard channel of the traffic tests
  task automatic standard_transmitters(int cell_id, int sf0);
    for (int c = 0; c < NC; c++)
      open_transmitter(c, cell_id + 7 * c, sf0, CHANNEL_MULTIPATH, 5.0, 300.0 - 200.0 * c, 0.0, 40.0);
  endtask

  // samples of subframe 0 that reach the receiver ahead of subframe 1: the
  // receive enable is due 4,096 samples ahead, and the bring-up before it
  // took under 300
  localparam int STREAM_LEAD = 5120;

  // tests

  task automatic test_basic(int ports, int scheme);
    for (int c = 0; c < NC; c++) begin
      plan[c].push_back(idle_plan(ports));
      for (int m = 0; m < 4; m++) plan[c].push_back(sf_plan(ports, scheme, m, m == 2 ? random_rbs() : all_rbs()));
    end
    standard_transmitters(1, 8);
    initialize();
    for (int c = 0; c < NC; c++) start_carrier(c, 1, plan[c].size() - 1);
    wait fork;
    for (int c = 0; c < NC; c++) check_carrier(c, "after the run");
  endtask

  task automatic test_unscheduled();
    plan[0].push_back(idle_plan(2));
    plan[0].push_back(sf_plan(2, 1, 1, all_rbs()));
    for (int i = 0; i < 5; i++) plan[0].push_back(sf_plan(2, 1, 0, '0));
    // subframe 0, where the central RBs lose their PSS, SSS and PBCH symbols
    plan[0].push_back(sf_plan(2, 1, 2, {52'd0, 6'h3F, 42'd0} << 5));
    plan[0].push_back(sf_plan(2, 1, 0, '0));
    plan[0].push_back(sf_plan(2, 1, 0, all_rbs()));
    standard_transmitters(11, 3);
    initialize();
    traffic(0, plan[0].size() - 1);
    check_counters(0, 0, 0, 0, 0);
  endtask

  task automatic test_late_descriptor();
    int value;
    plan[0].push_back(idle_plan(1));
    plan[0].push_back(sf_plan(1, 0, 1, all_rbs()));
    plan[0].push_back(sf_plan(1, 0, 0, all_rbs()));
    plan[0].push_back(sf_plan(1, 0, 2, all_rbs()));
    plan[0].push_back(sf_plan(1, 0, 3, all_rbs()));
    plan[0].push_back(sf_plan(1, 0, 1, random_rbs()));
    plan[0][3].late = 1;
    plan[0][3].expect_out = 0;
    standard_transmitters(22, 5);
    initialize();
    fork
      traffic(0, plan[0].size() - 1);
      begin
        // underrun at subframe 3 and the drop at subframe 4, and nothing else
        wait_position(0, 4 * longint'(spsf) + spsf / 2);
        read_counter(0, REG_CNT_UNDERRUN, value);
        if (value != 1) fail($sformatf("CNT_UNDERRUN %0d after the late subframe, expected 1", value));
        read_counter(0, REG_CNT_LATE, value);
        if (value != 1) fail($sformatf("CNT_LATE %0d after the late subframe, expected 1", value));
      end
    join
    if (irq_events[irq_carrier_bit(0, IRQ_LATE)] == 0) fail("LATE interrupt never raised");
    if (irq_events[irq_carrier_bit(0, IRQ_UNDERRUN)] == 0) fail("UNDERRUN interrupt never raised");
  endtask

  task automatic test_port_change();
    plan[0].push_back(idle_plan(1));
    plan[0].push_back(sf_plan(1, 0, 0, all_rbs()));
    plan[0].push_back(sf_plan(2, 1, 1, all_rbs()));
    plan[0].push_back(sf_plan(4, 1, 2, all_rbs()));
    plan[0].push_back(sf_plan(2, 1, 3, random_rbs()));
    plan[0].push_back(sf_plan(1, 0, 1, all_rbs()));
    standard_transmitters(37, 2);
    initialize();
    traffic(0, plan[0].size() - 1);
    check_counters(0, 0, 0, 0, 0);
  endtask

  task automatic test_crs_edge(int cell_id);
    plan[0].push_back(idle_plan(2));
    plan[0].push_back(sf_plan(2, 1, 1, all_rbs()));
    plan[0].push_back(sf_plan(2, 1, 2, all_rbs()));
    plan[0].push_back(sf_plan(2, 1, 0, all_rbs()));
    standard_transmitters(cell_id, 4);
    initialize();
    traffic(0, plan[0].size() - 1);
    check_counters(0, 0, 0, 0, 0);
  endtask

  task automatic test_flat_noiseless();
    plan[0].push_back(idle_plan(2));
    for (int m = 0; m < 4; m++) plan[0].push_back(sf_plan(2, 1, m, all_rbs()));
    open_transmitter(0, 100, 9, CHANNEL_FLAT, 0.0, 0.0, 0.0, NO_NOISE);
    initialize();
    traffic(0, plan[0].size() - 1);
    check_counters(0, 0, 0, 0, 0);
  endtask

  task automatic test_reset_traffic();
    longint base_index;
    int value;
    plan[0].push_back(idle_plan(1));
    for (int i = 0; i < 3; i++) plan[0].push_back(sf_plan(1, 0, i, all_rbs()));
    for (int i = 0; i < 4; i++) plan[0].push_back(sf_plan(1, 0, 3 - i, all_rbs()));
    standard_transmitters(45, 0);
    initialize();
    configure_carrier(0, cell_id_of[0]);
    bring_up(0, base_index);
    receive(0, next_seq(0), 3);

    // reset in the middle of subframe 3 with LLRs in flight
    wait_position(0, 3 * longint'(spsf) + spsf / 3);
    while (m_axis_llr_tvalid !== 1'b1 && drv_position(0) < 4 * longint'(spsf)) @(posedge clk);
    drv_allow_stall(0, 1);
    isr_enable = 0;
    @(posedge clk);
    rst_n <= 0;
    repeat (8) @(posedge clk);
    void'(decoder.flush(0));

    // a read presented in the first cycle after reset is accepted in the second
    direct_read <= 1;
    direct_araddr <= 12'(carrier_base(0) + REG_STATUS);
    direct_arvalid <= 1;
    rst_n <= 1;
    @(posedge clk);
    if (s_axil_arready !== 1'b0) fail("arready high in the first cycle after reset");
    @(posedge clk);
    if (s_axil_arready !== 1'b1) fail("read presented in the first cycle after reset not accepted in the second");
    direct_arvalid <= 0;
    direct_rready <= 1;
    begin
      int waited = 0;
      while (s_axil_rvalid !== 1'b1 && waited < 100) begin
        @(posedge clk);
        waited++;
      end
      if (s_axil_rvalid !== 1'b1) fail("no read data after reset");
      else if (s_axil_rdata !== 32'h1 || s_axil_rresp !== 2'b00)
        fail($sformatf("STATUS after reset reads 0x%08x resp %0d, expected 0x00000001 OKAY", s_axil_rdata,
                       s_axil_rresp));
      @(posedge clk);
    end
    direct_rready <= 0;
    direct_read <= 0;
    isr_enable = 1;

    // every register at its reset value, then reception from scratch
    reg_read(carrier_base(0) + REG_CTRL, value);
    if (value != 0) fail($sformatf("CTRL 0x%08x after reset", value));
    reg_read(carrier_base(0) + REG_CELL_CFG, value);
    if (value != 'h50000) fail($sformatf("CELL_CFG 0x%08x after reset", value));
    reg_read(REG_IRQ_ENABLE, value);
    if (value != 0) fail($sformatf("IRQ_ENABLE 0x%08x after reset", value));
    initialize();
    configure_carrier(0, cell_id_of[0]);
    bring_up(0, base_index);
    receive(0, next_seq(0), plan[0].size() - 1);
    wait_position(0, longint'(plan[0].size()) * spsf);
    wait_drained(0, 2 * SUBFRAME_CYCLES);
  endtask

  // reset values after rst_n, for the registers that the large reset test reads back
  task automatic check_reset_values(int written_address, int written_value);
    int value;
    int expected;
    int global_regs[] = '{REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_IRQ_PENDING, REG_SEARCH_CFG, REG_SEARCH_STATUS,
                          REG_SSS_RESULT, REG_SSS_TIME, REG_SSS_METRIC};
    int carrier_regs[] = '{REG_CTRL, REG_STATUS, REG_CELL_CFG, REG_FRAME_OFFSET, REG_FREQ_INIT, REG_BACKOFF,
                           REG_LOOP_GAIN, REG_GAIN, REG_DC_SHIFT, REG_LLR_SCALE, REG_CNT_REFUSED, REG_CNT_LATE,
                           REG_CNT_UNDERRUN, REG_CNT_NO_CONTEXT, REG_TRK_COUNT, REG_TRK_FREQ, REG_TRK_TIMING,
                           REG_TRK_SLIPS, REG_MEAS_RSRP, REG_MEAS_RSSI, REG_MEAS_SINR, REG_DESC_CFG0, REG_DESC_CFG1,
                           REG_DESC_RB0, REG_DESC_RB0 + 4, REG_DESC_RB0 + 8, REG_DESC_RB0 + 12};
    foreach (global_regs[i]) begin
      reg_read(global_regs[i], value);
      expected = global_regs[i] == REG_SEARCH_CFG ? 'h400 : 0;
      if (value != expected)
        fail($sformatf("register 0x%03x reads 0x%08x after reset, expected 0x%08x", global_regs[i], value, expected));
    end
    for (int i = 0; i < 8; i++) begin
      reg_read(REG_CAND_INFO + 16 * i, value);
      if (value != 0) fail($sformatf("CAND_INFO[%0d] 0x%08x after reset", i, value));
    end
    for (int c = 0; c < NC; c++) begin
      check_lanes(c, 0, "after reset");
      foreach (carrier_regs[i]) begin
        int address = carrier_base(c) + carrier_regs[i];
        reg_read(address, value);
        case (carrier_regs[i])
          REG_STATUS: expected = 1;
          REG_CELL_CFG: expected = 'h50000;
          default: expected = 0;
        endcase
        if (address == written_address) expected = written_value;
        if (value != expected)
          fail($sformatf("register 0x%03x reads 0x%08x after reset, expected 0x%08x", address, value, expected));
      end
    end
  endtask

  // rst_n with both carriers receiving: LLRs of both in flight, a descriptor queued and contexts in use
  task automatic test_large_reset();
    int value;
    int last_seq = 7;
    int resyncs[NC];
    int staged_address = carrier_base(1) + REG_DESC_RB0;
    int staged_value = 'h5A5AA5A5;
    for (int c = 0; c < NC; c++) begin
      int ports = c == 0 ? 2 : 1;
      plan[c].push_back(idle_plan(ports));
      for (int seq = 1; seq <= last_seq; seq++)
        plan[c].push_back(sf_plan(ports, ports == 1 ? 0 : 1, (seq + c) % 4, seq % 3 == 2 ? random_rbs() : all_rbs()));
    end
    standard_transmitters(81, 2);
    initialize();
    for (int c = 0; c < NC; c++) begin
      automatic int cc = c;
      fork
        begin
          longint base_index;
          configure_carrier(cc, cell_id_of[cc]);
          bring_up(cc, base_index);
          receive(cc, next_seq(cc), 4);
        end
      join_none
    end
    wait fork;
    for (int c = 0; c < NC; c++) check_lanes(c, 1, "before the reset");

    // late in subframe 3, after subframe 4 was queued
    wait_position(0, 3 * longint'(spsf) + spsf * 2 / 3 + $urandom_range(2000));
    for (int c = 0; c < NC; c++) begin
      reg_read(carrier_base(c) + REG_STATUS, value);
      if (value[6:4] != 1 || value[11:8] == 0)
        fail($sformatf("carrier %0d STATUS 0x%08x before the reset, expected a queued descriptor and a busy context",
                       c, value));
    end
    while (m_axis_llr_tvalid !== 1'b1 && drv_position(0) < 4 * longint'(spsf)) @(posedge clk);
    $display("reset at cycle %0d, sample %0d, %0d and %0d beats pending", cycle, drv_position(0), decoder.pending(0),
             decoder.pending(1));
    for (int c = 0; c < NC; c++) drv_allow_stall(c, 1);
    isr_enable = 0;
    @(posedge clk);
    rst_n <= 0;
    @(posedge clk);
    if (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0 || s_axil_bvalid !== 1'b0 ||
        s_axil_rvalid !== 1'b0 || irq !== 1'b0)
      fail("AXI4-Lite ready or valid or irq high in the first cycle with rst_n low");
    if (s_axis_rx_tready !== '0) fail("s_axis_rx_tready high in the first cycle with rst_n low");
    repeat (7) @(posedge clk);
    for (int c = 0; c < NC; c++) begin
      void'(decoder.flush(c));
      resyncs[c] = drv_resyncs(c);
    end

    // a read, a write and the samples of every lane presented in the first cycle after reset
    direct_read <= 1;
    direct_araddr <= 12'(carrier_base(1) + REG_STATUS);
    direct_arvalid <= 1;
    direct_rready <= 1;
    direct_write <= 1;
    direct_awaddr <= 12'(staged_address);
    direct_awvalid <= 1;
    direct_wdata <= staged_value;
    direct_wvalid <= 1;
    direct_bready <= 1;
    rst_n <= 1;
    @(posedge clk);
    if (s_axil_arready !== 1'b0 || s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0)
      fail("AXI4-Lite ready high in the first cycle after reset");
    if (s_axis_rx_tvalid !== '1)
      fail($sformatf("s_axis_rx_tvalid %b in the first cycle after reset", s_axis_rx_tvalid));
    if (s_axis_rx_tready !== '0) fail("a sample accepted in the first cycle after reset, with every input disabled");
    if (m_axis_llr_tvalid !== 1'b0) fail("m_axis_llr_tvalid high in the first cycle after reset");
    @(posedge clk);
    if (s_axil_arready !== 1'b1) fail("read presented in the first cycle after reset not accepted in the second");
    if (s_axil_awready !== 1'b1 || s_axil_wready !== 1'b1)
      fail("write presented in the first cycle after reset not accepted in the second");
    direct_arvalid <= 0;
    direct_awvalid <= 0;
    direct_wvalid <= 0;
    begin
      bit read_done = 0;
      bit write_done = 0;
      for (int waited = 0; waited < 100 && !(read_done && write_done); waited++) begin
        @(posedge clk);
        if (!read_done && s_axil_rvalid === 1'b1) begin
          read_done = 1;
          if (s_axil_rdata !== 32'h1 || s_axil_rresp !== 2'b00)
            fail($sformatf("carrier 1 STATUS after reset reads 0x%08x resp %0d, expected 0x00000001 OKAY",
                           s_axil_rdata, s_axil_rresp));
        end
        if (!write_done && s_axil_bvalid === 1'b1) begin
          write_done = 1;
          if (s_axil_bresp !== 2'b00) fail($sformatf("write after reset answered %0d, expected OKAY", s_axil_bresp));
        end
      end
      if (!read_done) fail("no read data after reset");
      if (!write_done) fail("no write response after reset");
    end
    direct_rready <= 0;
    direct_bready <= 0;
    @(posedge clk);
    direct_read <= 0;
    direct_write <= 0;
    isr_enable = 1;

    // reset values, no sample taken while the inputs are disabled, then reception from scratch
    check_reset_values(staged_address, staged_value);
    for (int c = 0; c < NC; c++)
      if (drv_resyncs(c) != resyncs[c]) fail($sformatf("carrier %0d: samples accepted before its input enable", c));
    initialize();
    for (int c = 0; c < NC; c++) start_carrier(c, 5, last_seq);
    wait fork;
    for (int c = 0; c < NC; c++) check_carrier(c, "after the restart");
  endtask

  // both carriers on one sample clock 10 ppm off, with both loops on, over a flat channel whose delay is known
  task automatic test_large_slip();
    int value;
    real drift_ppm = 10.0;
    real drift;
    for (int c = 0; c < NC; c++) begin
      plan[c].push_back(idle_plan(2));
      for (int i = 0; i < 6; i++) plan[c].push_back(sf_plan(2, 1, (i + c) % 2, all_rbs()));
      open_transmitter(c, 150 + 7 * c, 1, CHANNEL_FLAT, 0.0, 300.0 - 200.0 * c, drift_ppm, 40.0);
    end
    loop_gain = slip_loop_gain;
    initialize();
    for (int c = 0; c < NC; c++) start_carrier(c, 1, plan[c].size() - 1);
    wait fork;

    // one slip per sample of drift, to within one. The timing loop keeps the
    // delay of its first update, in subframe 2, and follows the drift from there.
    drift = loop_drift(drift_ppm, 1, plan[0].size() - 1);
    for (int c = 0; c < NC; c++) begin
      read_counter(c, REG_TRK_SLIPS, value);
      $display("carrier %0d: window slips %0d, drift %.2f samples", c, value, drift);
      if (real'(value) < drift - 1.0 || real'(value) > drift + 1.0)
        fail($sformatf("carrier %0d: %0d window slips for a drift of %.2f samples", c, value, drift));
      check_carrier(c, "after the run");
    end
  endtask

  task automatic test_drain();
    longint base_index;
    int value;
    int c = NC - 1;
    for (int n = 0; n < NC; n++) begin
      plan[n].push_back(idle_plan(2));
      for (int i = 0; i < 3; i++) plan[n].push_back(sf_plan(2, 1, i, all_rbs()));
      for (int i = 0; i < 4; i++) plan[n].push_back(sf_plan(2, 1, 3 - i, all_rbs()));
    end
    standard_transmitters(60, 6);
    initialize();
    for (int n = 0; n < NC - 1; n++) start_carrier(n, 1, plan[n].size() - 1);
    configure_carrier(c, cell_id_of[c]);
    bring_up(c, base_index);
    receive(c, next_seq(c), 3);
    check_lanes(c, 1, "before the drain");

    // drain with LLRs in flight
    wait_position(c, 3 * longint'(spsf) + spsf / 2);
    while (m_axis_llr_tvalid !== 1'b1 && drv_position(c) < 4 * longint'(spsf)) @(posedge clk);
    drv_allow_stall(c, 1);
    reg_write(carrier_base(c) + REG_CTRL, 0);
    $display("drain written in subframe %0d, %0d beats pending", drv_position(c) / spsf, decoder.pending(c));
    reg_read(carrier_base(c) + REG_STATUS, value);
    if (value[1] != 1'b1) fail($sformatf("EPOCH not toggled by the drain, STATUS 0x%08x", value));
    if (value[6:4] != 0) fail($sformatf("queue not emptied by the drain, STATUS 0x%08x", value));
    wait_idle(c, 500, "after the drain", value);
    if (value[11:8] != 0) fail($sformatf("contexts still in use when idle, STATUS 0x%08x", value));
    check_lanes(c, 0, "after the drain");
    void'(decoder.flush(c));
    wait_cycles(1000);
    if (irq_events[irq_carrier_bit(c, IRQ_IDLE)] == 0) fail("IDLE interrupt not raised by the drain");

    // re-enable with the initial word 3 kHz off, so that the acquisition
    // must measure the offset again from a cleared CP correlator; its first
    // subframe runs uncorrected
    begin
      real true_cfo = freq_init_hz[c];
      int first_seq;
      freq_init_hz[c] = true_cfo - 3000.0;
      bring_up(c, base_index);
      first_seq = next_seq(c);
      plan[c][first_seq].check_signs = 0;
      fork
        begin
          int word;
          int error;
          wait_position(c, longint'(first_seq + 1) * spsf + spsf / 4);
          reg_read(carrier_base(c) + REG_TRK_FREQ, word);
          error = ((word - freq_word(true_cfo)) <<< 8) >>> 8;
          $display("frequency word after the new acquisition: %0d, expected %0d", word & 'hFFFFFF,
                   freq_word(true_cfo));
          if (error > freq_word(50.0) || error < -freq_word(50.0))
            fail($sformatf("TRK_FREQ 0x%06x after the new acquisition, expected 0x%06x within 50 Hz",
                           word & 'hFFFFFF, freq_word(true_cfo)));
        end
      join_none
      receive(c, first_seq, plan[c].size() - 1);
    end
    wait_position(c, longint'(plan[c].size()) * spsf);
    wait_drained(c, 2 * SUBFRAME_CYCLES);
    check_lanes(c, 1, "after the restart");
    wait fork;
  endtask

  task automatic test_timing_slip();
    int value;
    real drift_ppm = 10.0;
    real drift;
    plan[0].push_back(idle_plan(2));
    for (int i = 0; i < 6; i++) plan[0].push_back(sf_plan(2, 1, i % 2, all_rbs()));
    open_transmitter(0, 150, 1, CHANNEL_FLAT, 5.0, 300.0, drift_ppm, 40.0);
    loop_gain = slip_loop_gain;
    initialize();
    traffic(0, plan[0].size() - 1);
    read_counter(0, REG_TRK_SLIPS, value);

    // the window holds less than a sample of error at either end of the run,
    // so the slips count the drift in samples to within one. The timing loop
    // keeps the delay of its first update, in subframe 2, and follows the drift
    // from there.
    drift = loop_drift(drift_ppm, 1, plan[0].size() - 1);
    $display("window slips: %0d, drift %.2f samples", value, drift);
    if (real'(value) < drift - 1.0 || real'(value) > drift + 1.0)
      fail($sformatf("%0d window slips for a drift of %.2f samples", value, drift));
    check_counters(0, 0, 0, 0, 0);
  endtask

  // the same drift over the multipath channel, where the loop also follows
  // the channel's mean delay, so only bit-exactness and a slip are checked
  task automatic test_slip_multipath();
    int value;
    plan[0].push_back(idle_plan(2));
    for (int i = 0; i < 6; i++) plan[0].push_back(sf_plan(2, 1, i % 2, all_rbs()));
    open_transmitter(0, 150, 1, CHANNEL_MULTIPATH, 5.0, 300.0, 10.0, 40.0);
    loop_gain = slip_loop_gain;
    initialize();
    traffic(0, plan[0].size() - 1);
    read_counter(0, REG_TRK_SLIPS, value);
    $display("window slips: %0d", value);
    if (value == 0) fail("no window slip with a sample clock 10 ppm off");
    check_counters(0, 0, 0, 0, 0);
  endtask

  task automatic test_cfo_half_spacing();
    plan[0].push_back(idle_plan(1));
    for (int i = 0; i < 4; i++) plan[0].push_back(sf_plan(1, 0, i, all_rbs()));
    open_transmitter(0, 271, 6, CHANNEL_MULTIPATH, 5.0, 7000.0, 0.0, 40.0);
    freq_init_hz[0] = 0.0;
    // the acquisition subframe runs uncorrected
    plan[0][1].check_signs = 0;
    initialize();
    traffic(0, plan[0].size() - 1);
    check_counters(0, 0, 0, 0, 0);
  endtask

  task automatic test_overflow();
    longint base_index;
    int value;
    plan[0].push_back(idle_plan(1));
    for (int i = 0; i < 5; i++) plan[0].push_back(sf_plan(1, 0, i % 4, all_rbs()));
    plan[0][2].check_signs = 0;
    standard_transmitters(77, 1);
    initialize();
    configure_carrier(0, cell_id_of[0]);
    bring_up(0, base_index);
    fork
      receive(0, next_seq(0), plan[0].size() - 1);
      begin
        // samples arriving faster than the front end drains them
        wait_position(0, 2 * longint'(spsf) + spsf / 2);
        drv_burst(0, 400);
        wait_cycles(2000);
        reg_read(REG_LANE_STATUS, value);
        $display("lane 0: %0d overflows counted for the burst", value[31:16]);
        if (value[31:16] == 0) fail("no overflow counted on lane 0 after the burst");
        else if (value[31:16] > 400) fail($sformatf("%0d overflows counted for a 400-sample burst", value[31:16]));
        // a sample is dropped only when the FIFO is full
        if (value[31:16] != 0 && value[5:0] != INPUT_FIFO_DEPTH)
          fail($sformatf("lane 0: FIFO peak %0d after overflows, expected %0d", value[5:0], INPUT_FIFO_DEPTH));
        reg_write(REG_LANE_STATUS, 0);
        reg_read(REG_LANE_STATUS, value);
        if (value[31:16] != 0) fail($sformatf("OVERFLOWS %0d after the clearing write", value[31:16]));
        if (value[5:0] != INPUT_FIFO_DEPTH)
          fail($sformatf("lane 0: FIFO peak %0d after the clearing write, expected %0d", value[5:0], INPUT_FIFO_DEPTH));
        wait_cycles(2000);
        if (irq_events[IRQ_OVERFLOW] == 0) fail("OVERFLOW interrupt not raised");
      end
    join
    wait_position(0, longint'(plan[0].size()) * spsf);
    wait_drained(0, 2 * SUBFRAME_CYCLES);
  endtask

  task automatic test_search_lock();
    longint base_index;
    int value, result, frame_time, expected_time, error_ts, fhyp, best;
    int first_rx;
    for (int s = 0; s < 70; s++) begin
      plan[0].push_back(sf_plan(2, 1, 0, all_rbs()));
      plan[0][s].push = 0;
    end
    open_transmitter(0, 213, 7, CHANNEL_MULTIPATH, 5.0, 2000.0, 0.0, 20.0);
    initialize();
    reg_write(carrier_base(0) + REG_GAIN, gain_word);
    reg_write(carrier_base(0) + REG_DC_SHIFT, dc_shift);
    enable_input(0, base_index);
    // one half-frame and a threshold of 8 times the floor keep the candidate list, and so the SSS time, short
    reg_write(REG_SEARCH_CFG, 0 | (1 << 8) | (search_threshold << 16));
    reg_write(REG_SEARCH_CTRL, 1);
    begin
      bit done = 0;
      longint start = cycle;
      fork
        begin
          @(search_done);
          done = 1;
        end
      join_none
      while (!done && cycle - start < 50 * SUBFRAME_CYCLES) begin
        wait_cycles(1000);
        if ((cycle - start) % SUBFRAME_CYCLES < 1000) begin
          reg_read(REG_SEARCH_STATUS, value);
          $display("cycle %0d: SEARCH_STATUS 0x%08x", cycle, value);
        end
      end
      if (!done) begin
        fail("search never finished");
        for (int i = 0; i < 8; i++) begin
          int info, time_ts;
          reg_read(REG_CAND_INFO + 16 * i, info);
          reg_read(REG_CAND_TIME + 16 * i, time_ts);
          $display("candidate %0d: info 0x%08x time %0d", i, info, time_ts);
        end
        return;
      end
    end
    for (int i = 0; i < 8; i++) begin
      int info, time_ts;
      reg_read(REG_CAND_INFO + 16 * i, info);
      reg_read(REG_CAND_TIME + 16 * i, time_ts);
      if (info[0]) $display("candidate %0d: root %0d fhyp %0d time %0d", i, info[5:4], info[9:8], time_ts);
    end
    reg_read(REG_SSS_RESULT, result);
    reg_read(REG_SSS_TIME, frame_time);
    if (mqr_monitors_pkg::sss_monitor_on && mqr_monitors_pkg::sss_compared != 1)
      fail($sformatf("%0d SSS results compared with the model, expected 1", mqr_monitors_pkg::sss_compared));
    expected_time = frame_offset_of(0, base_index);
    error_ts = frame_time - expected_time;
    if (error_ts > FRAME_TS / 2) error_ts -= FRAME_TS;
    if (error_ts < -FRAME_TS / 2) error_ts += FRAME_TS;
    if (!result[0]) fail("search found no cell");
    if (result[24:16] != 213) fail($sformatf("search found cell %0d, expected 213", result[24:16]));
    if (result[1]) fail("search reported extended CP");
    if (error_ts > 16 || error_ts < -16)
      fail($sformatf("frame time %0d, expected %0d (error %0d Ts)", frame_time, expected_time, error_ts));
    $display("search: cell %0d, frame time %0d, expected %0d", result[24:16], frame_time, expected_time);

    // at 20 MHz an instant is lost only after an input overflow
    check_lanes(0, 1, "after the search");
    check_search_registers("after the search");

    // frequency hypothesis of the first candidate with the found root
    best = -1;
    for (int i = 0; i < 8 && best < 0; i++) begin
      reg_read(REG_CAND_INFO + 16 * i, value);
      if (value[0] && value[5:4] == result[24:16] % 3) begin
        best = i;
        fhyp = value[9:8];
      end
    end
    if (best < 0) begin
      fail("no candidate with the found root");
      fhyp = 1;
    end

    // software latency, then the result is loaded and reception starts
    wait_cycles(3000);
    configure_carrier(0, result[24:16]);
    reg_write(carrier_base(0) + REG_FRAME_OFFSET, frame_time);
    reg_write(carrier_base(0) + REG_FREQ_INIT, freq_word((fhyp - 1) * 9000.0));
    first_rx = next_seq(0);
    if (first_rx + 3 >= plan[0].size()) begin
      fail("search took longer than the plan");
      return;
    end
    // the first received subframe runs on the coarse frequency while the CP correlation measures the rest
    for (int s = first_rx; s < first_rx + 3; s++) plan[0][s].push = 1;
    plan[0][first_rx].check_signs = 0;
    receive(0, first_rx, first_rx + 2);
    wait_position(0, longint'(first_rx + 2) * spsf + spsf / 2);
    read_counter(0, REG_CNT_LATE, value);
    if (value != 0) fail($sformatf("CNT_LATE %0d after lock", value));
    read_counter(0, REG_CNT_UNDERRUN, value);
    if (value != 0) fail($sformatf("CNT_UNDERRUN %0d after lock", value));
    wait_position(0, longint'(first_rx + 3) * spsf);
    wait_drained(0, 2 * SUBFRAME_CYCLES);

    // reception holds the front-end stream, which must still lose no instant
    check_lanes(0, 1, "after reception");
    check_search_registers("after reception");
  endtask

  // found cell and no lost instant since the start
  task automatic check_search_registers(string when);
    int value;
    reg_read(REG_SEARCH_STATUS, value);
    if (value != 'h6) fail($sformatf("SEARCH_STATUS 0x%08x %s, expected PSS_DONE and DONE alone", value, when));
    reg_read(REG_SEARCH_OVERRUNS, value);
    if (value != 0) fail($sformatf("SEARCH_OVERRUNS %0d %s, expected 0", value, when));
  endtask

  // outcome
  task automatic report();
    longint worst = 0;
    int subframes = 0;
    for (int c = 0; c < NC; c++) begin
      for (int i = 0; i < decoder.completed[c].size(); i++) begin
        int seq = decoder.completed[c][i];
        longint last_input = drv_last_sample(c, seq);
        longint latency = decoder.last_llr_cycle[c][seq] - last_input;
        subframes++;
        if (last_input < 0) fail($sformatf("carrier %0d subframe %0d: no last input sample recorded", c, seq));
        else begin
          if (latency > worst) worst = latency;
          if (check_latency && latency > LATENCY_LIMIT)
            fail($sformatf("carrier %0d subframe %0d: last LLR %0d cycles after its last input sample, limit %0d",
                           c, seq, latency, LATENCY_LIMIT));
        end
      end
      if (drv_errors(c) != 0) fail($sformatf("driver %0d reported %0d errors", c, drv_errors(c)));
      if (tx[c] != null && mqr_tx_dpi_clipped(tx[c]) != 0)
        $display("carrier %0d: %0d I and Q parts of the transmitted samples clipped to 16 bits", c,
                 mqr_tx_dpi_clipped(tx[c]));
    end
    for (int m = 0; m < 4; m++) begin
      real ber = decoder.bits_checked[m] ? real'(decoder.bit_errors[m]) / decoder.bits_checked[m] : 0.0;
      if (decoder.bits_checked[m] != 0)
        $display("modulation %0d: %0d bits checked, %0d sign errors (%e)", m, decoder.bits_checked[m],
                 decoder.bit_errors[m], ber);
      if (ber > ber_limit[m])
        fail($sformatf("modulation %0d: sign error rate %e above %e", m, ber, ber_limit[m]));
    end
    $display("subframes completed %0d, groups %0d, beats %0d, zero LLRs %0d, worst latency %0d cycles", subframes,
             decoder.groups_seen, decoder.beats_seen, decoder.zero_llrs, worst);
    errors += decoder.errors + software.errors;
`ifdef MQR_MONITORS
    // a unit monitor that saw no transaction is not a pass
    for (int u = 0; u < $size(dut.u_rx.u_monitors.mismatches); u++) begin
      if (!dut.u_rx.u_monitors.enabled[u]) continue;
      // a search without reception passes only the front end
      if (search_alone && dut.u_rx.u_monitors.unit_name[u] != "frontend") continue;
      if (dut.u_rx.u_monitors.transactions[u] == 0)
        fail($sformatf("%s monitor saw no transaction", dut.u_rx.u_monitors.unit_name[u]));
      else if (dut.u_rx.u_monitors.mismatches[u] != 0)
        fail($sformatf("%s monitor: %0d mismatches", dut.u_rx.u_monitors.unit_name[u],
                       dut.u_rx.u_monitors.mismatches[u]));
    end
`else
    $display("unit monitors, SSS comparison and cover points not built without MQR_MONITORS, not checked");
`endif
  endtask

  // watchdog
  always @(posedge clk)
    if (budget > 0 && cycle >= budget) begin
      budget = 0;
      fail($sformatf("cycle budget exhausted at cycle %0d", cycle));
      fork
        begin
          isr_enable = 0;
          diagnose();
          report();
          $display("TEST %s FAILED (%0d errors)", test_name, errors);
          $finish;
        end
      join_none
    end

  // register state for the failure report
  task automatic diagnose();
    int value;
    reg_read(REG_IRQ_STATUS, value);
    $display("IRQ_STATUS 0x%08x", value);
    for (int lane = 0; lane < L; lane++) begin
      reg_read(REG_LANE_STATUS + 4 * lane, value);
      $display("LANE_STATUS[%0d] 0x%08x", lane, value);
    end
    for (int c = 0; c < NC; c++) begin
      $display("carrier %0d: driver at sample %0d, %0d beats pending", c, drv_position(c), decoder.pending(c));
      foreach (diag_offsets[i]) begin
        reg_read(carrier_base(c) + diag_offsets[i], value);
        $display("carrier %0d register 0x%03x = 0x%08x", c, diag_offsets[i], value);
      end
    end
  endtask

  int diag_offsets[] = '{'h000, 'h004, 'h040, 'h044, 'h048, 'h04C, 'h050, 'h054, 'h058, 'h05C, 'h060, 'h068};

  // reset rules: every ready and valid output low in reset and in the first cycle after
  logic reset_sampled = 1;
  always @(posedge clk) begin
    reset_sampled <= rst_n;
    // checked in every cycle that follows an edge with rst_n low
    if (!reset_sampled) begin
      if (s_axis_rx_tready !== '0) fail("s_axis_rx_tready high in reset");
      if (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0)
        fail("AXI4-Lite ready high in reset");
      if (s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0) fail("AXI4-Lite response valid in reset");
      if (irq !== 1'b0) fail("irq high in reset");
    end
  end

`include "tests_reset.svh"
`include "tests_drift.svh"
`include "tests_cover.svh"
`include "tests_trk.svh"
`include "tests_interp.svh"
`include "tests_mmse.svh"
`include "tests_throughput.svh"
`include "tests_accuracy.svh"
`include "tests_cover2.svh"
`include "tests_stall.svh"
`include "tests_short.svh"
`include "tests_control.svh"
`include "tests_power.svh"
`include "tests_headroom.svh"
`include "tests_srch.svh"

  initial begin
    direct_read = 0;
    direct_araddr = '0;
    direct_arvalid = 0;
    direct_rready = 0;
    direct_write = 0;
    direct_awaddr = '0;
    direct_awvalid = 0;
    direct_wdata = '0;
    direct_wvalid = 0;
    direct_bready = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic_single";
    if (!$value$plusargs("budget=%d", budget)) budget = 4 * SUBFRAME_CYCLES;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("llr_drop=%d", decoder.drop_percent));
    void'($value$plusargs("gain=%d", gain_word));
    void'($value$plusargs("dc_shift=%d", dc_shift));
    void'($value$plusargs("backoff=%d", backoff));
    void'($value$plusargs("loop_gain=%h", loop_gain));
    void'($value$plusargs("slip_loop_gain=%h", slip_loop_gain));
    void'($value$plusargs("search_threshold=%d", search_threshold));
    void'($value$plusargs("stall_cycles=%d", stall_overrun_cycles));
    // stream data of any test for the NumPy model, outside the accuracy runs
    void'($value$plusargs("dump_dir=%s", dump_dir));
    if (dump_dir != "" && test_name != "large_accuracy") void'(acc_open(dump_dir));
    void'($urandom(seed));
    ber_limit[0] = 0.0;
    ber_limit[1] = 1e-4;
    ber_limit[2] = 1e-3;
    ber_limit[3] = 3e-2;
    $display("test %s, seed %0d, budget %0d cycles, build %0d carriers %0d antennas", test_name, seed, budget, NC, NA);

    rst_n = 0;
    repeat (16) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    for (int c = 0; c < NC; c++) drv_allow_stall(c, 1);

    case (test_name)
      "basic_single": begin
        fork
          test_basic(1, 0);
          start_streams();
        join
      end
      "basic_sfbc", "large_basic": begin
        if (test_name == "large_basic" && NC != 2) fail("large_basic runs on the large build only");
        fork
          test_basic(2, 1);
          start_streams();
        join
      end
      "unscheduled": fork test_unscheduled(); start_streams(); join
      "late_descriptor": fork test_late_descriptor(); start_streams(); join
      "port_change": fork test_port_change(); start_streams(); join
      "crs_edge_low": fork test_crs_edge(0); start_streams(); join
      "crs_edge_high": fork test_crs_edge(503); start_streams(); join
      "flat_noiseless": begin
        for (int m = 0; m < 4; m++) ber_limit[m] = 0.0;
        fork test_flat_noiseless(); start_streams(); join
      end
      "flat_points", "flat_backoff": begin
        // cell 0 puts a CRS on the lowest subcarrier and cell 503 on the highest
        for (int m = 0; m < 4; m++) ber_limit[m] = 0.0;
        check_points = 1;
        if (test_name == "flat_points") fork test_flat_points(0, '{0, 16, 72, 144}); start_streams(); join
        else fork test_flat_points(503, '{72, 144, 0, 16}); start_streams(); join
        report_flat_points();
      end
      "power_offset": begin
        plan_pa = 2;
        plan_pb = 2;
        fork test_basic(2, 1); start_streams(); join
      end
      "reset_traffic": fork test_reset_traffic(); start_streams(); join
      "large_reset", "large_slip": begin
        if (NC != 2) fail($sformatf("%s runs on the large build only", test_name));
        else if (test_name == "large_reset") fork test_large_reset(); start_streams(); join
        else fork test_large_slip(); start_streams(); join
      end
      "drain", "large_drain": begin
        if (test_name == "large_drain" && NC != 2) fail("large_drain runs on the large build only");
        fork test_drain(); start_streams(); join
      end
      "timing_slip": fork test_timing_slip(); start_streams(); join
      "burst_boundary": fork test_burst_boundary(); start_streams(); join
      "slip_multipath": fork test_slip_multipath(); start_streams(); join
      "cfo_half_spacing": fork test_cfo_half_spacing(); start_streams(); join
      "drift_pos_flat", "drift_neg_flat", "drift_pos_multipath", "drift_neg_multipath", "large_drift_pos_flat",
          "large_drift_neg_flat", "large_drift_pos_multipath", "large_drift_neg_multipath":
      fork run_drift(); start_streams(); join
      "overflow": fork test_overflow(); start_streams(); join
      "search_lock": begin
        early_stream = 0;
        fork test_search_lock(); start_streams(); join
      end
      "ahead_stall": fork test_ahead_stall(); start_streams(); join
      "slip_later", "slip_earlier", "drain_quiet", "large_mmse_ol3": fork run_cover2(test_name); start_streams(); join
      "reset_fft": fork test_reset_mid("fft"); start_streams(); join
      "reset_llr_hold": fork test_reset_mid("llr"); start_streams(); join
      "drain_fft", "drain_llr_hold", "large_drain_fft", "large_drain_hold": begin
        if (test_name.substr(0, 4) == "large" && NC != 2) fail($sformatf("%s runs on the large build only", test_name));
        else if (test_name == "drain_fft" || test_name == "large_drain_fft")
          fork test_drain_mid("fft", 0); start_streams(); join
        else fork test_drain_mid("llr", NC - 1); start_streams(); join
      end
      "drain_sweep", "drain_sweep2", "drain_sweep3": fork test_drain_sweep(5); start_streams(); join
      "search_reset": begin
        early_stream = 0;
        fork test_search_event(1); start_streams(); join
      end
      "search_drain": begin
        early_stream = 0;
        fork test_search_event(0); start_streams(); join
      end
      "mmse_cl2", "mmse_cl4", "mmse_ol", "mmse_multipath", "mmse_port_change", "mmse_rank_one", "mmse_flat_points",
          "large_mmse_cl2", "large_mmse_cl4", "large_mmse_ol", "large_mmse_multipath", "large_mmse_port_change",
          "large_mmse_rank_one", "large_mmse_flat_points", "large_mmse_latency":
      fork run_mmse(test_name); start_streams(); join
      "power_schemes", "power_layers", "zero_channel", "large_power_schemes", "large_power_layers",
          "large_zero_channel", "large_power_ramp", "large_power_full":
      fork run_power(test_name); start_streams(); join
      "large_doppler_flat", "large_doppler_multipath": begin
        if (NC != 2) fail($sformatf("%s runs on the large build only", test_name));
        else if (test_name == "large_doppler_flat") fork test_doppler(CHANNEL_FLAT_FADING); start_streams(); join
        else fork test_doppler(CHANNEL_MULTIPATH); start_streams(); join
      end
      "gating_1port": fork test_gating(1); start_streams(); join
      "gating_ext_4port": fork test_gating_ext(); start_streams(); join
      "gating_4port": fork test_gating(4); start_streams(); join
      "stall_reuse": fork test_stall_reuse(1, 101); start_streams(); join
      "stall_reuse_4port": fork test_stall_reuse(4, 98); start_streams(); join
      "stall_backlog": fork test_stall_backlog(); start_streams(); join
      "stall_overrun": fork test_stall_overrun(1, stall_overrun_cycles); start_streams(); join
      "trk_acq_freq": begin
        ber_limit[1] = 0.0;
        fork test_acq_freq(1688.0, 'hFF62); start_streams(); join
      end
      "trk_acq_freq_neg": begin
        ber_limit[1] = 0.0;
        fork test_acq_freq(-4475.0, 'h4162); start_streams(); join
      end
      "srch_drain_sweep", "large_srch_drain_sweep": begin
        if (test_name == "large_srch_drain_sweep" && NC != 2) fail("large_srch_drain_sweep runs on the large build only");
        else fork test_srch_drain_sweep(150, 360); start_streams(); join
      end
      "large_srch_switch": begin
        if (NC != 2) fail("large_srch_switch runs on the large build only");
        else fork test_srch_switch(400); start_streams(); join
      end
      "trk_acq_slip_pos": fork test_acq_timing(7441.0, 0); start_streams(); join
      "trk_acq_slip_neg": fork test_acq_timing(-7380.0, 144); start_streams(); join
      "large_throughput", "large_throughput_short": begin
        // the full run keeps the start of its published figures (Top-level verification, Sustained throughput)
        if (test_name == "large_throughput") early_stream = 0;
        fork run_throughput(test_name); start_streams(); join
      end
      "large_accuracy": begin
        // likewise for the accuracy figures
        early_stream = 0;
        if (NC != 2) fail("large_accuracy runs on the large build only");
        else fork test_accuracy(); start_streams(); join
      end
      "short_sfbc", "short_mmse": fork test_short(test_name); start_streams(); join
      "sparse_control": begin
        for (int m = 0; m < 4; m++) ber_limit[m] = 0.0;
        fork test_sparse_control(); start_streams(); join
        report_flat_points();
      end
      "headroom_sfbc4", "large_headroom_sfbc4": begin
        for (int m = 0; m < 4; m++) ber_limit[m] = 0.0;
        if (test_name == "large_headroom_sfbc4" && NC != 2) fail("large_headroom_sfbc4 runs on the large build only");
        else fork test_headroom_sfbc4(); start_streams(); join
        report_flat_points();
      end
      "headroom_multipath": begin
        for (int m = 0; m < 4; m++) ber_limit[m] = 0.0;
        fork test_headroom_multipath(); start_streams(); join
        report_flat_points();
      end
      "search_level", "search_level_low": begin
        early_stream = 0;
        search_alone = 1;
        fork test_search_level(test_name == "search_level" ? 4096 : 1024); start_streams(); join
      end
      default: fail($sformatf("no test named %s", test_name));
    endcase

    for (int lane = 0; lane < L; lane++) begin
      int value;
      reg_read(REG_LANE_STATUS + 4 * lane, value);
      $display("lane %0d: input FIFO peak %0d", lane, value[5:0]);
    end
    if (dump_dir != "" && test_name != "large_accuracy") begin
      acc_close();
      acc_write_plan(dump_dir, test_name, 0.0, 0);
    end
    report();
    $display("finished at cycle %0d", cycle);
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED (%0d errors)", test_name, errors);
    $finish;
  end

  // streams start once the transmitters exist, all carriers in the same cycle.
  // Subframe 0 carries no traffic, so the stream skips most of it: the
  // samples ahead of the start are drawn and dropped by the driver
  task automatic start_streams();
    for (int c = 0; c < NC; c++) wait (tx[c] != null);
    @(posedge clk);
    if (early_stream && stream_start == 0) stream_start = spsf - STREAM_LEAD;
    for (int c = 0; c < NC; c++) drv_start(c, tx[c], stream_start);
  endtask

endmodule
