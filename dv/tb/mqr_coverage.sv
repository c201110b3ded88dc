`include "mqr_defs.vh"

module mqr_coverage #(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4,
    parameter integer MAX_LAYERS   = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [                              NUM_CARRIERS-1:0] cfg_input_en,
    input wire [                              NUM_CARRIERS-1:0] cfg_rx_en,
    input wire [               NUM_CARRIERS*`MQR_CELL_ID_W-1:0] cfg_cell_id,
    input wire [NUM_CARRIERS*`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_table,
    input wire [                              NUM_CARRIERS-1:0] unit_busy,

    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,

    input wire [          NUM_CARRIERS-1:0] trk_sf_req,
    input wire [NUM_CARRIERS*`MQR_SF_W-1:0] trk_sf_num,
    input wire [          NUM_CARRIERS-1:0] trk_slip,
    input wire [       NUM_CARRIERS*16-1:0] trk_timing,

    input wire                  td_valid,
    input wire                  td_ready,
    input wire                  td_first,
    input wire                  td_eos,
    input wire [`MQR_TAG_W-1:0] td_tag,

    input wire                      crs_valid,
    input wire [`MQR_CRS_IDX_W-1:0] crs_idx,
    input wire [   `MQR_PORT_W-1:0] crs_port,
    input wire                      crs_last,
    input wire [    `MQR_TAG_W-1:0] crs_tag,

    input wire [                NUM_CARRIERS-1:0] dm_valid,
    input wire [                NUM_CARRIERS-1:0] dm_ready,
    input wire [                NUM_CARRIERS-1:0] dm_eos,
    input wire [NUM_CARRIERS*`MQR_LLR_USER_W-1:0] dm_user,
    input wire [     NUM_CARRIERS*`MQR_CTX_W-1:0] dm_ctx,

    input wire                       m_axis_llr_tvalid,
    input wire                       m_axis_llr_tready,
    input wire [`MQR_LLR_USER_W-1:0] m_axis_llr_tuser,

    input wire pss_busy,
    input wire pss_done,
    input wire pss_overrun,
    input wire sss_busy,
    input wire sss_done,
    input wire sss_found
);

  localparam integer NC = NUM_CARRIERS;
  localparam integer DESC_QUEUE = 4;

  // mode codes {SCHEME, PORTS, LAYERS} as the descriptor holds them
  localparam logic [5:0] SINGLE_1PORT = 6'b00_00_00;
  localparam logic [5:0] SFBC_2PORT = 6'b01_01_00;
  localparam logic [5:0] SFBC_FSTD_4PORT = 6'b01_10_00;
  localparam logic [5:0] CL_2PORT_1LAYER = 6'b10_01_00;
  localparam logic [5:0] CL_2PORT_2LAYER = 6'b10_01_01;
  localparam logic [5:0] CL_4PORT_1LAYER = 6'b10_10_00;
  localparam logic [5:0] CL_4PORT_2LAYER = 6'b10_10_01;
  localparam logic [5:0] CL_4PORT_3LAYER = 6'b10_10_10;
  localparam logic [5:0] CL_4PORT_4LAYER = 6'b10_10_11;
  localparam logic [5:0] OL_2PORT_2LAYER = 6'b11_01_01;
  localparam logic [5:0] OL_4PORT_2LAYER = 6'b11_10_01;
  localparam logic [5:0] OL_4PORT_3LAYER = 6'b11_10_10;
  localparam logic [5:0] OL_4PORT_4LAYER = 6'b11_10_11;

  localparam int DRAIN_IDLE = 0;
  localparam int DRAIN_RECEIVING = 1;
  localparam int DRAIN_LLRS = 2;

  localparam int DESCRIPTOR_MATCH = 0;
  localparam int DESCRIPTOR_LATE = 1;
  localparam int DESCRIPTOR_AHEAD = 2;
  localparam int DESCRIPTOR_EMPTY = 3;

  localparam int SEARCH_FOUND = 0;
  localparam int SEARCH_NOT_FOUND = 1;
  localparam int SEARCH_OVERRUN = 2;

  // transmission modes of up to two layers
  covergroup mode_cg with function sample (logic [5:0] mode, logic [1:0] modulation);
    mode_cp: coverpoint mode {
      bins single_1port = {SINGLE_1PORT};
      bins sfbc_2port = {SFBC_2PORT};
      bins sfbc_fstd_4port = {SFBC_FSTD_4PORT};
      bins cl_2port_1layer = {CL_2PORT_1LAYER};
      bins cl_2port_2layer = {CL_2PORT_2LAYER};
      bins cl_4port_1layer = {CL_4PORT_1LAYER};
      bins cl_4port_2layer = {CL_4PORT_2LAYER};
      bins ol_2port_2layer = {OL_2PORT_2LAYER};
      bins ol_4port_2layer = {OL_4PORT_2LAYER};
      // the push of any other combination is refused, so no LLR may carry one
      illegal_bins single_port_refused = {[1 : 15]};
      illegal_bins diversity_refused = {[16 : 19], [21 : 23], [25 : 31]};
      illegal_bins multiplexing_one_port = {[32 : 35], [48 : 51]};
      illegal_bins reserved_ports = {[44 : 47], [60 : 63]};
      illegal_bins two_ports_wide = {38, 39, 54, 55};
      illegal_bins open_loop_one_layer = {52, 56};
      // three and four layers go to wide_mode_cg where the build has them
      illegal_bins beyond_build = {
        CL_4PORT_3LAYER, CL_4PORT_4LAYER, OL_4PORT_3LAYER, OL_4PORT_4LAYER
      };
    }
    modulation_cp: coverpoint modulation {
      bins qpsk = {0}; bins qam16 = {1}; bins qam64 = {2}; bins qam256 = {3};
    }
    mode_x_modulation: cross mode_cp, modulation_cp;
  endgroup

  // constructed only in a build of more than two layers
  covergroup wide_mode_cg with function sample (logic [5:0] mode, logic [1:0] modulation);
    mode_cp: coverpoint mode {
      bins cl_4port_3layer = {CL_4PORT_3LAYER};
      bins cl_4port_4layer = {CL_4PORT_4LAYER};
      bins ol_4port_3layer = {OL_4PORT_3LAYER};
      bins ol_4port_4layer = {OL_4PORT_4LAYER};
    }
    modulation_cp: coverpoint modulation {
      bins qpsk = {0}; bins qam16 = {1}; bins qam64 = {2}; bins qam256 = {3};
    }
    mode_x_modulation: cross mode_cp, modulation_cp;
  endgroup

  covergroup crs_edge_cg with function sample (bit highest);
    edge_cp: coverpoint highest {bins lowest_subcarrier = {0}; bins highest_subcarrier = {1};}
  endgroup

  covergroup slip_cg with function sample (bit later, int symbol);
    direction_cp: coverpoint later {bins earlier = {0}; bins later = {1};}
    symbol_cp: coverpoint symbol {
      bins sym0 = {0}; bins sym1_6 = {[1 : 6]}; bins sym7 = {7}; bins sym8_13 = {[8 : 13]};
    }
    direction_x_symbol: cross direction_cp, symbol_cp;
  endgroup

  covergroup descriptor_cg with function sample (int outcome);
    outcome_cp: coverpoint outcome {
      bins match = {DESCRIPTOR_MATCH};
      bins late = {DESCRIPTOR_LATE};
      bins ahead = {DESCRIPTOR_AHEAD};
      bins empty_queue = {DESCRIPTOR_EMPTY};
    }
  endgroup

  covergroup llr_stall_cg with function sample (int length);
    length_cp: coverpoint length {
      bins cycles_1 = {1};
      bins cycles_2_7 = {[2 : 7]};
      bins cycles_8_255 = {[8 : 255]};
      bins cycles_256_up = {[256 : $]};
    }
  endgroup

  covergroup drain_cg with function sample (int state);
    state_cp: coverpoint state {
      bins llrs_in_flight = {DRAIN_LLRS};
      bins receiving = {DRAIN_RECEIVING};
      bins not_receiving = {DRAIN_IDLE};
    }
  endgroup

  covergroup reset_cg with function sample (bit llrs_in_flight, bit units_busy, bit search_busy);
    output_cp: coverpoint llrs_in_flight {bins llrs_in_flight = {1}; ignore_bins output_idle = {0};}
    // a reset while only other units are busy, so LLRs in flight take precedence
    pipeline_cp: coverpoint units_busy iff (!llrs_in_flight) {
      bins pipeline_busy = {1}; ignore_bins pipeline_idle = {0};
    }
    search_cp: coverpoint search_busy {bins search_busy = {1}; ignore_bins search_idle = {0};}
  endgroup

  covergroup search_cg with function sample (int outcome);
    outcome_cp: coverpoint outcome {
      bins found = {SEARCH_FOUND};
      bins not_found = {SEARCH_NOT_FOUND};
      bins overrun = {SEARCH_OVERRUN};
    }
  endgroup

  mode_cg mode_coverage = new();
  wide_mode_cg wide_mode_coverage;
  crs_edge_cg crs_edge_coverage = new();
  slip_cg slip_coverage = new();
  descriptor_cg descriptor_coverage = new();
  llr_stall_cg llr_stall_coverage = new();
  drain_cg drain_coverage = new();
  reset_cg reset_coverage = new();
  search_cg search_coverage = new();

  initial if (MAX_LAYERS > 2) wide_mode_coverage = new();

  function automatic logic [`MQR_CTX_FIELD_W-1:0] ctx_of(input int carrier, input int number);
    return ctx_table[(carrier*`MQR_NUM_CTX+number)*`MQR_CTX_FIELD_W+:`MQR_CTX_FIELD_W];
  endfunction

  // mode and modulation of every LLR beat of a lane
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NC; c++) begin
        if (dm_valid[c] && dm_ready[c] && !dm_eos[c]) begin
          logic [`MQR_CTX_FIELD_W-1:0] ctx;
          logic [5:0] mode;
          int layers;
          int layer;
          bit second_codeword;
          logic [1:0] modulation;
          bit wide;
          ctx = ctx_of(c, dm_ctx[c*`MQR_CTX_W+:`MQR_CTX_W]);
          mode = {`MQR_CTX_SCHEME(ctx), `MQR_CTX_PORTS(ctx), `MQR_CTX_LAYERS(ctx)};
          layers = `MQR_CTX_LAYERS(ctx) + 1;
          layer = dm_user[c*`MQR_LLR_USER_W+`MQR_LLR_USER_LAYER_LSB+:2];

          // layers of codeword 1, 3GPP TS 36.211, section 6.3.3.2
          second_codeword = `MQR_CTX_SCHEME(ctx) >= 2 && layers > 1 && layer >= layers / 2;
          modulation = second_codeword ? `MQR_CTX_MOD1(ctx) : `MQR_CTX_MOD0(ctx);

          wide = mode inside {CL_4PORT_3LAYER, CL_4PORT_4LAYER, OL_4PORT_3LAYER, OL_4PORT_4LAYER};
          if (MAX_LAYERS > 2 && wide) wide_mode_coverage.sample(mode, modulation);
          else mode_coverage.sample(mode, modulation);
        end
      end
    end
  end

  // CRS on the lowest and highest subcarrier, 3GPP TS 36.211, section 6.10.1.2
  function automatic int crs_offset(input logic [`MQR_TAG_W-1:0] tag, input int port,
                                    input int cell_id);
    int symbols = `MQR_TAG_CPEXT(tag) ? 6 : 7;
    int l = `MQR_TAG_SYM(tag) % symbols;
    int slot = 2 * `MQR_TAG_SF(tag) + `MQR_TAG_SYM(tag) / symbols;
    int v;
    case (port)
      0: v = (l == 0) ? 0 : 3;
      1: v = (l == 0) ? 3 : 0;
      2: v = 3 * (slot % 2);
      default: v = 3 + 3 * (slot % 2);
    endcase
    return (v + cell_id % 6) % 6;
  endfunction

  always @(posedge clk) begin
    if (rst_n && crs_valid) begin
      automatic int carrier = `MQR_TAG_CARRIER(crs_tag);
      automatic
      int
      offset = crs_offset(
          crs_tag, crs_port, cfg_cell_id[carrier*`MQR_CELL_ID_W+:`MQR_CELL_ID_W]
      );
      if (crs_idx == 0 && offset == 0) crs_edge_coverage.sample(0);
      if (crs_last && offset == 5) crs_edge_coverage.sample(1);
    end
  end

  // window slips by direction and the symbol whose window they move
  bit slip_seen[NC];
  int previous_slip[NC];
  int previous_sym[NC];
  int previous_sf[NC];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NC; c++) begin
        slip_seen[c] = 0;
        previous_sym[c] = -1;
      end
    end else begin
      if (td_valid && td_ready && td_first && !td_eos && `MQR_TAG_ANT(td_tag) == 0) begin
        automatic int carrier = `MQR_TAG_CARRIER(td_tag);
        automatic int sym = `MQR_TAG_SYM(td_tag);
        automatic int sf = `MQR_TAG_SF(td_tag);
        automatic int slip = $signed(`MQR_TAG_SLIP(td_tag));
        automatic int last_sym = `MQR_TAG_CPEXT(td_tag) ? 11 : 13;
        automatic int timing = $signed(trk_timing[carrier*16+:16]);

        // The slip sum of the tag restarts at the subframe boundary, so the
        // direction of a slip onto symbol 0 is read from the sign of the timing
        // state left by that close. A state of exactly 0 leaves it open.
        if (sym == 0) begin
          if (slip_seen[carrier] && previous_sym[carrier] == last_sym &&
              sf == (previous_sf[carrier] + 1) % 10 && timing != 0)
            slip_coverage.sample(timing > 0, 0);
        end else if (sym == previous_sym[carrier] + 1 && slip != previous_slip[carrier]) begin
          slip_coverage.sample(slip > previous_slip[carrier], sym);
        end
        previous_slip[carrier] = slip;
        previous_sym[carrier] = sym;
        previous_sf[carrier] = sf;
        slip_seen[carrier] = 0;
      end
      for (int c = 0; c < NC; c++) if (trk_slip[c]) slip_seen[c] = 1;
    end
  end

  // descriptor queue of each carrier as the register writes build it
  logic [11:0] write_address;
  logic [31:0] write_data;
  int queue_sf[NC][$];
  int staged_sf[NC];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NC; c++) queue_sf[c].delete();
    end else begin
      if (s_axil_awvalid && s_axil_awready) write_address = s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) write_data = s_axil_wdata;
      if (s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'b00 && write_address[11:10] == 2'b01) begin
        automatic int c = write_address[9];
        if (c < NC) begin
          if (write_address[8:0] == 9'h080) staged_sf[c] = write_data[3:0];
          if (write_address[8:0] == 9'h098 && queue_sf[c].size() < DESC_QUEUE)
            queue_sf[c].push_back(staged_sf[c]);
        end
      end
      for (int c = 0; c < NC; c++) begin
        if (trk_sf_req[c]) begin
          automatic int n = trk_sf_num[c*`MQR_SF_W+:`MQR_SF_W];
          automatic bit decided = 0;
          while (!decided && queue_sf[c].size() > 0) begin
            automatic int d = (n - queue_sf[c][0] + 10) % 10;
            if (d == 0) begin
              descriptor_coverage.sample(DESCRIPTOR_MATCH);
              void'(queue_sf[c].pop_front());
              decided = 1;
            end else if (d <= 5) begin
              descriptor_coverage.sample(DESCRIPTOR_LATE);
              void'(queue_sf[c].pop_front());
            end else begin
              descriptor_coverage.sample(DESCRIPTOR_AHEAD);
              decided = 1;
            end
          end
          if (!decided) descriptor_coverage.sample(DESCRIPTOR_EMPTY);
        end
      end
    end
  end

  // stall lengths on the output
  int stall;

  always @(posedge clk) begin
    if (!rst_n) begin
      stall = 0;
    end else if (m_axis_llr_tvalid && !m_axis_llr_tready) begin
      stall++;
    end else if (stall != 0) begin
      llr_stall_coverage.sample(stall);
      stall = 0;
    end
  end

  // what was in flight at a drain or a reset
  logic [NC-1:0] input_en_last;
  logic rst_n_last;
  logic output_busy_last;
  logic [NC-1:0] lane_output_last;
  logic [NC-1:0] unit_busy_last;
  logic [NC-1:0] rx_en_last;
  logic search_busy_last;
  bit released;

  // the start state may be random, so a reset counts only once one was released
  initial released = 0;

  always @(posedge clk) begin
    if (rst_n) released <= 1;
    rst_n_last <= rst_n;
    input_en_last <= cfg_input_en;
    output_busy_last <= m_axis_llr_tvalid || |dm_valid;
    unit_busy_last <= unit_busy;
    rx_en_last <= cfg_rx_en;
    search_busy_last <= pss_busy || sss_busy;
    for (int c = 0; c < NC; c++)
    lane_output_last[c] <= dm_valid[c] ||
          (m_axis_llr_tvalid && m_axis_llr_tuser[`MQR_LLR_USER_CARRIER_LSB] == c);
    if (rst_n && rst_n_last && released) begin
      for (int c = 0; c < NC; c++) begin
        if (input_en_last[c] && !cfg_input_en[c]) begin
          if (lane_output_last[c]) drain_coverage.sample(DRAIN_LLRS);
          else if (rx_en_last[c]) drain_coverage.sample(DRAIN_RECEIVING);
          else drain_coverage.sample(DRAIN_IDLE);
        end
      end
    end
    if (!rst_n && rst_n_last && released)
      reset_coverage.sample(output_busy_last, |unit_busy_last, search_busy_last);
  end

  // search outcomes
  always @(posedge clk) begin
    if (rst_n) begin
      if (sss_done) search_coverage.sample(sss_found ? SEARCH_FOUND : SEARCH_NOT_FOUND);
      if (pss_overrun) search_coverage.sample(SEARCH_OVERRUN);
    end
  end

  // the verdict is taken from the coverage data of all runs, these lines only inform
  final begin
    $display("covergroup mode_cg %0.1f %%", mode_coverage.get_inst_coverage());
    if (MAX_LAYERS > 2)
      $display("covergroup wide_mode_cg %0.1f %%", wide_mode_coverage.get_inst_coverage());
    $display("covergroup crs_edge_cg %0.1f %%", crs_edge_coverage.get_inst_coverage());
    $display("covergroup slip_cg %0.1f %%", slip_coverage.get_inst_coverage());
    $display("covergroup descriptor_cg %0.1f %%", descriptor_coverage.get_inst_coverage());
    $display("covergroup llr_stall_cg %0.1f %%", llr_stall_coverage.get_inst_coverage());
    $display("covergroup drain_cg %0.1f %%", drain_coverage.get_inst_coverage());
    $display("covergroup reset_cg %0.1f %%", reset_coverage.get_inst_coverage());
    $display("covergroup search_cg %0.1f %%", search_coverage.get_inst_coverage());
  end

endmodule
