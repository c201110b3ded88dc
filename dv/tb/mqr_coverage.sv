`include "mqr_defs.vh"

// bins are counted by hand, because Verilator reports no covergroup
// coverage; every bin prints as "COVER point.bin hits" at the end
module mqr_coverage #(
    parameter integer NUM_CARRIERS = 2,
    parameter integer NUM_ANTENNAS = 4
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

    input wire [           NUM_CARRIERS-1:0] dm_valid,
    input wire [           NUM_CARRIERS-1:0] dm_ready,
    input wire [NUM_CARRIERS*`MQR_CTX_W-1:0] dm_ctx,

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

  longint hits[string];

  function automatic void hit(input string name);
    if (!hits.exists(name)) $error("cover bin %s is not declared", name);
    else hits[name]++;
  endfunction

  // every bin, so that an unhit one prints 0
  initial begin
    automatic string modulations[4] = '{"qpsk", "16qam", "64qam", "256qam"};
    foreach (modulations[m]) begin
      hits[{"mode.single_1port_", modulations[m]}] = 0;
      hits[{"mode.sfbc_2port_", modulations[m]}] = 0;
      hits[{"mode.sfbc_fstd_4port_", modulations[m]}] = 0;
    end
    hits["crs_edge.lowest_subcarrier"] = 0;
    hits["crs_edge.highest_subcarrier"] = 0;
    hits["slip.later_sym1_6"] = 0;
    hits["slip.later_sym7"] = 0;
    hits["slip.later_sym8_13"] = 0;
    hits["slip.earlier_sym1_6"] = 0;
    hits["slip.earlier_sym7"] = 0;
    hits["slip.earlier_sym8_13"] = 0;
    hits["slip.sym0"] = 0;
    hits["descriptor.match"] = 0;
    hits["descriptor.late"] = 0;
    hits["descriptor.ahead"] = 0;
    hits["descriptor.empty_queue"] = 0;
    hits["llr_stall.1"] = 0;
    hits["llr_stall.2_7"] = 0;
    hits["llr_stall.8_255"] = 0;
    hits["llr_stall.256_up"] = 0;
    hits["drain.llrs_in_flight"] = 0;
    hits["drain.receiving"] = 0;
    hits["drain.not_receiving"] = 0;
    hits["reset.llrs_in_flight"] = 0;
    hits["reset.pipeline_busy"] = 0;
    hits["reset.search_busy"] = 0;
    hits["search.found"] = 0;
    hits["search.not_found"] = 0;
    hits["search.overrun"] = 0;
  end

  function automatic logic [`MQR_CTX_FIELD_W-1:0] ctx_of(input int carrier, input int number);
    return ctx_table[(carrier*`MQR_NUM_CTX+number)*`MQR_CTX_FIELD_W+:`MQR_CTX_FIELD_W];
  endfunction

  // transmission scheme, CRS ports and modulation of every LLR beat of a lane
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NC; c++) begin
        if (dm_valid[c] && dm_ready[c]) begin
          logic [`MQR_CTX_FIELD_W-1:0] ctx;
          string modulation;
          ctx = ctx_of(c, dm_ctx[c*`MQR_CTX_W+:`MQR_CTX_W]);
          case (
          `MQR_CTX_MOD0(ctx)
          )
            0: modulation = "qpsk";
            1: modulation = "16qam";
            2: modulation = "64qam";
            default: modulation = "256qam";
          endcase
          case ({
            `MQR_CTX_SCHEME(ctx), `MQR_CTX_PORTS(ctx)
          })
            {2'd0, 2'd0} : hit({"mode.single_1port_", modulation});
            {2'd1, 2'd1} : hit({"mode.sfbc_2port_", modulation});
            {2'd1, 2'd2} : hit({"mode.sfbc_fstd_4port_", modulation});
            default: ;
          endcase
        end
      end
    end
  end

  // CRS on the lowest and highest subcarrier (3GPP TS 36.211, section 6.10.1.2)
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
      if (crs_idx == 0 && offset == 0) hit("crs_edge.lowest_subcarrier");
      if (crs_last && offset == 5) hit("crs_edge.highest_subcarrier");
    end
  end

  // window slips, by direction and the symbol whose window they move
  int slip_seen[NC];
  int previous_slip[NC];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NC; c++) slip_seen[c] = 0;
    end else begin
      if (td_valid && td_ready && td_first && !td_eos && `MQR_TAG_ANT(td_tag) == 0) begin
        automatic int carrier = `MQR_TAG_CARRIER(td_tag);
        automatic int sym = `MQR_TAG_SYM(td_tag);
        automatic int slip = $signed(`MQR_TAG_SLIP(td_tag));
        string where;
        where = sym == 7 ? "sym7" : sym < 7 ? "sym1_6" : "sym8_13";
        if (sym == 0) begin
          if (slip_seen[carrier] != 0) hit("slip.sym0");
        end else if (slip > previous_slip[carrier]) begin
          hit({"slip.later_", where});
        end else if (slip < previous_slip[carrier]) begin
          hit({"slip.earlier_", where});
        end
        previous_slip[carrier] = slip;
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
              hit("descriptor.match");
              void'(queue_sf[c].pop_front());
              decided = 1;
            end else if (d <= 5) begin
              hit("descriptor.late");
              void'(queue_sf[c].pop_front());
            end else begin
              hit("descriptor.ahead");
              decided = 1;
            end
          end
          if (!decided) hit("descriptor.empty_queue");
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
      if (stall == 1) hit("llr_stall.1");
      else if (stall < 8) hit("llr_stall.2_7");
      else if (stall < 256) hit("llr_stall.8_255");
      else hit("llr_stall.256_up");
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
          if (lane_output_last[c]) hit("drain.llrs_in_flight");
          else if (rx_en_last[c]) hit("drain.receiving");
          else hit("drain.not_receiving");
        end
      end
    end
    if (!rst_n && rst_n_last && released) begin
      if (output_busy_last) hit("reset.llrs_in_flight");
      else if (|unit_busy_last) hit("reset.pipeline_busy");
      if (search_busy_last) hit("reset.search_busy");
    end
  end

  // search outcomes
  always @(posedge clk) begin
    if (rst_n) begin
      if (sss_done) hit(sss_found ? "search.found" : "search.not_found");
      if (pss_overrun) hit("search.overrun");
    end
  end

  final begin
    foreach (hits[name]) $display("COVER %s %0d", name, hits[name]);
  end

endmodule
