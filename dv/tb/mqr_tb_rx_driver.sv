module mqr_tb_rx_driver #(
    parameter int CARRIER = 0,
    parameter int LANES = 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic [LANES*32-1:0]   tdata,
    output logic [   LANES-1:0]   tvalid,
    input  logic [   LANES-1:0]   tready
);
  import mqr_tb_pkg::*;

  chandle tx;
  bit active;
  int period = 10;
  int samples_per_subframe = 30720;

  // stream state
  longint position = -1;
  int timer;
  longint accepted;
  longint resync_index = -1;
  int resyncs;
  bit in_gap = 1;
  int burst_left;
  // the last sample sent, or -1 for a stream without end
  longint stop_index = -1;

  // tready low is expected while the input is disabled or in reset
  bit allow_stall = 1;
  int stalls_unexpected;
  int stalls_allowed;
  int errors;

  longint cycle;
  longint last_sample_cycle[int];

  // input level per subframe of the stream, when a test asks for it
  bit measure_level = 0;
  real level_energy[int];
  longint level_count[int];
  int level_peak[int];

  initial begin
    tdata = '0;
    tvalid = '0;
  end

  // the stream begins at sample first_index of the transmitter; the samples
  // ahead of it are drawn and dropped, so the transmitter's state stays the same
  function automatic void start(chandle handle, longint first_index = 0);
    int lane_value[4];
    tx = handle;
    samples_per_subframe = mqr_tx_dpi_samples_per_subframe(tx);
    period = 10 * (30720 / samples_per_subframe);
    for (longint index = 0; index < first_index; index++)
      if (mqr_tx_dpi_step(tx, lane_value[0], lane_value[1], lane_value[2], lane_value[3]) != 0) begin
        $error("driver %0d: transmitter failed: %s", CARRIER, mqr_tx_dpi_error(tx));
        errors++;
      end
    position = first_index - 1;
    timer = 0;
    active = 1;
  endfunction

  function automatic longint subframe_of(longint index);
    return index / samples_per_subframe;
  endfunction

  function automatic void count_level(int lane_value[4]);
    int sf = int'(subframe_of(position));
    if (!level_count.exists(sf)) begin
      level_energy[sf] = 0.0;
      level_count[sf] = 0;
      level_peak[sf] = 0;
    end
    for (int lane = 0; lane < LANES; lane++)
      for (int part = 0; part < 2; part++) begin
        int value = int'($signed(lane_value[lane][16*part+:16]));
        int magnitude = value < 0 ? -value : value;
        level_energy[sf] += real'(value) * real'(value);
        if (magnitude > level_peak[sf]) level_peak[sf] = magnitude;
      end
    level_count[sf] += 2 * LANES;
  endfunction

  always @(posedge clk) begin
    logic [LANES-1:0] taken;
    int lane_value[4];
    cycle <= cycle + 1;
    taken = tvalid & tready;

    if (taken[0]) begin
      accepted = accepted + 1;
      if (in_gap) begin
        resync_index = position;
        resyncs = resyncs + 1;
        in_gap = 0;
      end
      if (position % samples_per_subframe == samples_per_subframe - 1)
        last_sample_cycle[int'(subframe_of(position))] = cycle;
    end
    if (taken != '0 && taken != tvalid) begin
      $error("driver %0d: lanes of one carrier accepted in different cycles (%b of %b) at cycle %0d", CARRIER,
             taken, tvalid, cycle);
      errors++;
    end
    tvalid <= tvalid & ~taken;

    if (active && stop_index >= 0 && position >= stop_index && timer <= 0) active = 0;
    if (active) begin
      if (timer <= 0) begin
        if ((tvalid & ~taken) != '0) begin
          if (allow_stall) begin
            stalls_allowed++;
            in_gap = 1;
          end else begin
            stalls_unexpected++;
            if (stalls_unexpected <= 5)
              $error("driver %0d: sample %0d not accepted before the next was due, cycle %0d", CARRIER, position,
                     cycle);
            errors++;
          end
        end
        if (mqr_tx_dpi_step(tx, lane_value[0], lane_value[1], lane_value[2], lane_value[3]) != 0) begin
          $error("driver %0d: transmitter failed: %s", CARRIER, mqr_tx_dpi_error(tx));
          errors++;
        end
        position = position + 1;
        for (int lane = 0; lane < LANES; lane++) tdata[32*lane+:32] <= lane_value[lane];
        if (measure_level) count_level(lane_value);
        tvalid <= '1;
        if (burst_left > 0) begin
          burst_left--;
          timer = 0;
        end else begin
          timer = period - 1;
        end
      end else begin
        timer = timer - 1;
      end
    end
  end

  // a reset drops the sample in flight
  always @(negedge rst_n) in_gap = 1;

endmodule
