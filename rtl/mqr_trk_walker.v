`include "mqr_defs.vh"

module mqr_trk_walker (
    input wire clk,
    input wire rst_n,

    input wire                      cfg_input_en,
    input wire                      cfg_epoch,
    input wire                      cfg_cp_ext,
    input wire [     `MQR_BW_W-1:0] cfg_bw,
    input wire [   `MQR_TIME_W-1:0] cfg_frame_offset,
    input wire [`MQR_BACKOFF_W-1:0] cfg_backoff,

    input wire                   head_valid,
    input wire [`MQR_TIME_W-1:0] head_time,
    input wire                   head_near,
    input wire                   head_rx_en,

    output wire                                     sf_req,
    output wire [                    `MQR_SF_W-1:0] sf_num,
    input  wire                                     grant_valid,
    input  wire                                     grant_hit,
    input  wire [                   `MQR_CTX_W-1:0] grant_ctx,
    input  wire [`MQR_NUM_CTX*`MQR_CTX_FIELD_W-1:0] ctx_fields,

    input  wire                   pend_ready,
    input  wire [  `MQR_SF_W-1:0] pend_sf,
    input  wire [ `MQR_SYM_W-1:0] pend_sym,
    input  wire [            1:0] pend_slip,
    input  wire                   cfo_ready,
    input  wire [`MQR_FREQ_W-1:0] word,
    output wire                   start,
    output wire                   close,
    output wire                   apply_loop,
    output wire                   apply_cfo,
    output wire                   acquired,
    output wire                   sf_start,
    output wire                   slip,

    output wire [`MQR_TIME_W-1:0] target,
    output wire [`MQR_TIME_W-1:0] base_cur,
    output wire [`MQR_TIME_W-1:0] base_prev,
    output wire [            9:0] cp_cur,
    output wire [            9:0] cp_prev,
    output wire                   store_ok,
    output wire                   tail_ok_cur,
    output wire                   tail_ok_prev,
    output wire [            2:0] rate_shift,

    output wire                  dec_emit,
    output wire                  dec_first,
    output wire                  dec_last,
    output wire                  dec_token,
    output wire                  dec_freeze,
    output wire                  dec_window,
    output wire [`MQR_TAG_W-1:0] dec_tag,
    output wire [`MQR_SYM_W-1:0] dec_nsym,
    output wire [          31:0] dec_phase,

    output wire                 hold,
    output wire                 receiving,
    output wire [`MQR_BW_W-1:0] rate
);

  localparam integer TIME_W = `MQR_TIME_W;
  localparam integer SUBFRAME = `MQR_SUBFRAME_TS;
  localparam integer OFF_W = TIME_W + 2;
  localparam integer COUNT_W = 11;
  localparam signed [OFF_W:0] FRAME_WIDE = 22'sd307200;
  localparam signed [OFF_W-1:0] SUBFRAME_OFF = 21'sd30720;

  localparam [3:0] IDLE = 4'd0;
  localparam [3:0] SYNC1 = 4'd1;
  localparam [3:0] SYNC2 = 4'd2;
  localparam [3:0] SYNC3 = 4'd3;
  localparam [3:0] WAIT_SF = 4'd4;
  localparam [3:0] GRANT = 4'd5;
  localparam [3:0] SETUP1 = 4'd6;
  localparam [3:0] SETUP2 = 4'd7;
  localparam [3:0] SETUP3 = 4'd8;
  localparam [3:0] WAIT_OPEN = 4'd9;
  localparam [3:0] OPEN = 4'd10;

  localparam [`MQR_SYM_W-1:0] NO_SYMBOL = 4'd15;

  // symbol tables in Ts
  function [TIME_W-1:0] symbol_start;
    input extended;
    input [`MQR_SYM_W-1:0] symbol;
    begin
      if (extended) begin
        symbol_start = {6'd0, symbol, 9'd0} + {4'd0, symbol, 11'd0};
      end else begin
        case (symbol)
          4'd0: symbol_start = 19'd0;
          4'd1: symbol_start = 19'd2208;
          4'd2: symbol_start = 19'd4400;
          4'd3: symbol_start = 19'd6592;
          4'd4: symbol_start = 19'd8784;
          4'd5: symbol_start = 19'd10976;
          4'd6: symbol_start = 19'd13168;
          4'd7: symbol_start = 19'd15360;
          4'd8: symbol_start = 19'd17568;
          4'd9: symbol_start = 19'd19760;
          4'd10: symbol_start = 19'd21952;
          4'd11: symbol_start = 19'd24144;
          4'd12: symbol_start = 19'd26336;
          default: symbol_start = 19'd28528;
        endcase
      end
    end
  endfunction

  function [9:0] symbol_cp;
    input extended;
    input [`MQR_SYM_W-1:0] symbol;
    begin
      if (extended) begin
        symbol_cp = 10'd512;
      end else if (symbol == 4'd0 || symbol == 4'd7) begin
        symbol_cp = 10'd160;
      end else begin
        symbol_cp = 10'd144;
      end
    end
  endfunction

  // position plus a signed offset, folded into the frame
  function [TIME_W-1:0] wrap;
    input [TIME_W-1:0] position;
    input signed [OFF_W-1:0] offset;
    reg signed [OFF_W:0] sum;
    begin
      sum = $signed({2'b00, position}) + offset;
      if (sum < 0) begin
        sum = sum + FRAME_WIDE;
      end else if (sum >= FRAME_WIDE) begin
        sum = sum - FRAME_WIDE;
      end
      wrap = sum[TIME_W-1:0];
    end
  endfunction

  // state
  reg [3:0] state_reg;
  reg [`MQR_SF_W-1:0] sf_num_reg;
  reg [`MQR_SYM_W-1:0] sym_reg;
  reg [`MQR_SYM_W-1:0] prev_sym_reg;
  reg [TIME_W-1:0] boundary_reg;
  reg [TIME_W-1:0] target_reg;
  reg [TIME_W-1:0] base_cur_reg;
  reg [TIME_W-1:0] base_prev_reg;
  reg hit_reg;
  reg [`MQR_CTX_W-1:0] ctx_reg;
  reg [`MQR_SYM_W-1:0] nsym_reg;
  reg [`MQR_BW_W-1:0] rate_reg;
  reg [4:0] step_sel_reg;
  reg [`MQR_BACKOFF_W-1:0] backoff_reg;
  reg cpext_reg;
  reg [COUNT_W-1:0] count_reg;
  reg emit_reg;
  reg epoch_reg;
  reg signed [`MQR_TAG_SLIP_W-1:0] slip_sf_reg;
  reg acq_pending_reg;
  reg acq_sf_reg;
  reg [31:0] phase_reg;
  reg sf_req_reg;
  reg slip_reg;
  reg [TIME_W-1:0] sync_tau_reg;
  reg [TIME_W-1:0] sync_ns_reg;

  // rate-derived values
  reg [2:0] shift;
  reg [`MQR_NSIZE_W-1:0] nsize;
  always @(*) begin
    case (rate_reg)
      `MQR_BW_1M4: begin
        shift = 3'd4;
        nsize = `MQR_NSIZE_128;
      end
      `MQR_BW_3M: begin
        shift = 3'd3;
        nsize = `MQR_NSIZE_256;
      end
      `MQR_BW_5M: begin
        shift = 3'd2;
        nsize = `MQR_NSIZE_512;
      end
      `MQR_BW_10M: begin
        shift = 3'd1;
        nsize = `MQR_NSIZE_1024;
      end
      default: begin
        shift = 3'd0;
        nsize = `MQR_NSIZE_2048;
      end
    endcase
  end

  // oscillator step one-hot by shift, registered with the rate so that the
  // decode and its fan-out stay off the 32-bit accumulate
  function [4:0] step_select;
    input [`MQR_BW_W-1:0] bw;
    begin
      case (bw)
        `MQR_BW_1M4: step_select = 5'b10000;
        `MQR_BW_3M: step_select = 5'b01000;
        `MQR_BW_5M: step_select = 5'b00100;
        `MQR_BW_10M: step_select = 5'b00010;
        default: step_select = 5'b00001;
      endcase
    end
  endfunction

  wire    [31:0] word_wide = {{(32 - `MQR_FREQ_W) {word[`MQR_FREQ_W-1]}}, word};
  reg     [31:0] phase_step;
  integer        step_bit;
  always @(*) begin
    phase_step = 32'd0;
    for (step_bit = 0; step_bit < 5; step_bit = step_bit + 1) begin
      if (step_sel_reg[step_bit]) begin
        phase_step = phase_step | (word_wide << step_bit);
      end
    end
  end

  wire [COUNT_W-1:0] window_last = (11'd128 << nsize) - 1'b1;
  wire [`MQR_SYM_W-1:0] last_sym = cpext_reg ? 4'd11 : 4'd13;
  wire [4:0] step_ts = 5'd1 << shift;

  // next-symbol positions, settled two cycles after any input changes
  wire in_subframe = (state_reg == WAIT_OPEN) || (state_reg == OPEN);
  wire [`MQR_SYM_W-1:0] next_sym = in_subframe ? sym_reg + 1'b1 : 4'd0;
  wire [`MQR_TIME_W-1:0] next_start = symbol_start(cpext_reg, next_sym);
  wire [14:0] backoff_ts = {5'd0, backoff_reg} << shift;

  reg signed [OFF_W-1:0] pre_open_off_reg;
  reg [TIME_W-1:0] pre_start_off_reg;
  reg [TIME_W-1:0] pre_open_reg;
  reg [TIME_W-1:0] pre_start_reg;
  reg [TIME_W-1:0] pre_next_sf_reg;

  always @(posedge clk) begin
    pre_open_off_reg <= $signed(
        {2'b00, next_start}
    ) + $signed(
        {11'd0, symbol_cp(cpext_reg, next_sym)}
    ) - $signed(
        {6'd0, backoff_ts}
    );
    pre_start_off_reg <= next_start;
    pre_open_reg <= wrap(boundary_reg, pre_open_off_reg);
    pre_start_reg <= wrap(boundary_reg, $signed({2'b00, pre_start_off_reg}));
    pre_next_sf_reg <= wrap(boundary_reg, SUBFRAME_OFF);
  end

  // the same positions one sample later and earlier, settled long before a close
  wire signed [OFF_W-1:0] step_later = $signed({{(OFF_W - 5) {1'b0}}, step_ts});
  wire signed [OFF_W-1:0] step_earlier = -step_later;

  reg [TIME_W-1:0] open_later_reg;
  reg [TIME_W-1:0] open_earlier_reg;
  reg [TIME_W-1:0] start_later_reg;
  reg [TIME_W-1:0] start_earlier_reg;
  reg [TIME_W-1:0] next_sf_later_reg;
  reg [TIME_W-1:0] next_sf_earlier_reg;
  reg [TIME_W-1:0] boundary_later_reg;
  reg [TIME_W-1:0] boundary_earlier_reg;

  always @(posedge clk) begin
    open_later_reg       <= wrap(pre_open_reg, step_later);
    open_earlier_reg     <= wrap(pre_open_reg, step_earlier);
    start_later_reg      <= wrap(pre_start_reg, step_later);
    start_earlier_reg    <= wrap(pre_start_reg, step_earlier);
    next_sf_later_reg    <= wrap(pre_next_sf_reg, step_later);
    next_sf_earlier_reg  <= wrap(pre_next_sf_reg, step_earlier);
    boundary_later_reg   <= wrap(boundary_reg, step_later);
    boundary_earlier_reg <= wrap(boundary_reg, step_earlier);
  end

  function [TIME_W-1:0] pick;
    input signed [1:0] direction;
    input [TIME_W-1:0] later;
    input [TIME_W-1:0] same;
    input [TIME_W-1:0] earlier;
    begin
      if (direction == 2'sd1) begin
        pick = later;
      end else if (direction == -2'sd1) begin
        pick = earlier;
      end else begin
        pick = same;
      end
    end
  endfunction

  // start of reception
  reg [3:0] sync_k;
  integer m;
  always @(*) begin
    sync_k = 4'd0;
    for (m = 1; m < 10; m = m + 1) begin
      if ({13'd0, sync_tau_reg} >= m * SUBFRAME) begin
        sync_k = m[3:0];
      end
    end
  end

  wire [`MQR_SF_W-1:0] sync_next = (sync_k == 4'd9) ? 4'd0 : sync_k + 1'b1;
  wire [TIME_W:0] sync_diff = {1'b0, head_time} - {1'b0, cfg_frame_offset};
  wire [TIME_W-1:0] sync_wrapped = sync_diff[TIME_W-1:0] + 19'd307200;
  wire [TIME_W-1:0] sync_dist = sync_diff[TIME_W] ? sync_wrapped : sync_diff[TIME_W-1:0];

  // selected context, of which only two fields matter here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MQR_CTX_FIELD_W-1:0] grant_fields = ctx_fields[grant_ctx*`MQR_CTX_FIELD_W+:`MQR_CTX_FIELD_W];
  wire [`MQR_SYM_W-1:0] grant_nsym = `MQR_CTX_NSYM(grant_fields);
  wire [`MQR_BW_W-1:0] grant_bw = `MQR_CTX_BW(grant_fields);
  /* verilator lint_on UNUSEDSIGNAL */

  // events on this head
  wire starting = (state_reg == IDLE) && head_valid && head_rx_en;
  wire boundary = (state_reg == WAIT_SF) && head_valid && head_near;
  wire opening = (state_reg == WAIT_OPEN) && head_valid && head_near;
  wire closing = (state_reg == OPEN) && head_valid && (count_reg == window_last);
  wire emit_now = hit_reg && (sym_reg < nsym_reg);
  wire last_downlink = hit_reg && (nsym_reg == 4'd0 ? sym_reg == 4'd0 : sym_reg == nsym_reg - 1'b1);

  // an update is due two symbols after its own. The flag is registered to keep
  // the comparison off the close path.
  reg pend_due_reg;
  always @(posedge clk) begin
    if (!rst_n || !cfg_input_en) begin
      pend_due_reg <= 1'b0;
    end else begin
      pend_due_reg <= pend_ready && ((pend_sf != sf_num_reg) || ({1'b0, sym_reg} >= {1'b0, pend_sym} + 5'd2));
    end
  end

  wire loop_now = closing && pend_ready && pend_due_reg;
  wire cfo_now = closing && cfo_ready;
  wire signed [1:0] slip_dir = loop_now ? $signed(pend_slip) : 2'sd0;
  wire end_of_subframe = (sym_reg == last_sym);
  wire [TIME_W-1:0] next_boundary = pick(
      slip_dir, next_sf_later_reg, pre_next_sf_reg, next_sf_earlier_reg
  );

  always @(posedge clk) begin
    if (!rst_n || !cfg_input_en) begin
      state_reg       <= IDLE;
      sf_num_reg      <= {`MQR_SF_W{1'b0}};
      sym_reg         <= {`MQR_SYM_W{1'b0}};
      prev_sym_reg    <= NO_SYMBOL;
      boundary_reg    <= {TIME_W{1'b0}};
      target_reg      <= {TIME_W{1'b0}};
      base_cur_reg    <= {TIME_W{1'b0}};
      base_prev_reg   <= {TIME_W{1'b0}};
      hit_reg         <= 1'b0;
      ctx_reg         <= {`MQR_CTX_W{1'b0}};
      nsym_reg        <= {`MQR_SYM_W{1'b0}};
      rate_reg        <= cfg_bw;
      step_sel_reg    <= step_select(cfg_bw);
      backoff_reg     <= {`MQR_BACKOFF_W{1'b0}};
      cpext_reg       <= 1'b0;
      count_reg       <= {COUNT_W{1'b0}};
      emit_reg        <= 1'b0;
      epoch_reg       <= 1'b0;
      slip_sf_reg     <= {`MQR_TAG_SLIP_W{1'b0}};
      acq_pending_reg <= 1'b0;
      acq_sf_reg      <= 1'b0;
      phase_reg       <= 32'd0;
      sf_req_reg      <= 1'b0;
      slip_reg        <= 1'b0;
      sync_tau_reg    <= {TIME_W{1'b0}};
      sync_ns_reg     <= {TIME_W{1'b0}};
    end else begin
      sf_req_reg <= 1'b0;
      slip_reg   <= 1'b0;

      // oscillator, advanced once per group while receiving
      if (head_valid && state_reg != IDLE) begin
        phase_reg <= phase_reg + phase_step;
      end

      case (state_reg)
        IDLE: begin
          rate_reg <= cfg_bw;
          step_sel_reg <= step_select(cfg_bw);
          if (starting) begin
            state_reg       <= SYNC1;
            sync_tau_reg    <= sync_dist;
            phase_reg       <= 32'd0;
            acq_pending_reg <= 1'b1;
            acq_sf_reg      <= 1'b0;
            prev_sym_reg    <= NO_SYMBOL;
            hit_reg         <= 1'b0;
          end
        end
        SYNC1: begin
          state_reg <= SYNC2;
        end
        SYNC2: begin
          state_reg   <= SYNC3;
          sf_num_reg  <= sync_next;
          sync_ns_reg <= {15'd0, sync_next} * 19'd30720;
        end
        SYNC3: begin
          state_reg    <= WAIT_SF;
          boundary_reg <= wrap(cfg_frame_offset, $signed({2'b00, sync_ns_reg}));
          target_reg   <= wrap(cfg_frame_offset, $signed({2'b00, sync_ns_reg}));
          base_cur_reg <= wrap(cfg_frame_offset, $signed({2'b00, sync_ns_reg}));
          sym_reg      <= 4'd0;
        end
        WAIT_SF: begin
          if (boundary) begin
            if (!head_rx_en) begin
              state_reg <= IDLE;
            end else begin
              state_reg       <= GRANT;
              sf_req_reg      <= 1'b1;
              backoff_reg     <= cfg_backoff;
              cpext_reg       <= cfg_cp_ext;
              slip_sf_reg     <= {`MQR_TAG_SLIP_W{1'b0}};
              acq_sf_reg      <= acq_pending_reg;
              acq_pending_reg <= 1'b0;
              sym_reg         <= 4'd0;
            end
          end
        end
        GRANT: begin
          if (grant_valid) begin
            state_reg <= SETUP1;
            hit_reg   <= grant_hit;
            ctx_reg   <= grant_ctx;
            if (grant_hit) begin
              nsym_reg <= (grant_nsym > last_sym) ? last_sym + 1'b1 : grant_nsym;
              rate_reg <= grant_bw;
              step_sel_reg <= step_select(grant_bw);
            end else begin
              nsym_reg <= 4'd0;
            end
          end
        end
        SETUP1: begin
          state_reg <= SETUP2;
        end
        SETUP2: begin
          state_reg <= SETUP3;
        end
        SETUP3: begin
          state_reg  <= WAIT_OPEN;
          target_reg <= pre_open_reg;
        end
        WAIT_OPEN: begin
          if (opening) begin
            state_reg <= OPEN;
            count_reg <= 11'd1;
            emit_reg  <= emit_now;
            epoch_reg <= cfg_epoch;
          end
        end
        OPEN: begin
          if (head_valid) begin
            count_reg <= count_reg + 1'b1;
          end
          if (closing) begin
            slip_reg      <= (slip_dir != 2'sd0);
            slip_sf_reg   <= slip_sf_reg + {{(`MQR_TAG_SLIP_W - 2) {slip_dir[1]}}, slip_dir};
            base_prev_reg <= base_cur_reg;
            prev_sym_reg  <= sym_reg;
            if (end_of_subframe) begin
              state_reg    <= WAIT_SF;
              sym_reg      <= 4'd0;
              sf_num_reg   <= (sf_num_reg == 4'd9) ? 4'd0 : sf_num_reg + 1'b1;
              boundary_reg <= next_boundary;
              target_reg   <= next_boundary;
              base_cur_reg <= next_boundary;
              acq_sf_reg   <= 1'b0;
            end else begin
              state_reg <= WAIT_OPEN;
              sym_reg <= sym_reg + 1'b1;
              boundary_reg <= pick(
                  slip_dir, boundary_later_reg, boundary_reg, boundary_earlier_reg
              );
              target_reg <= pick(slip_dir, open_later_reg, pre_open_reg, open_earlier_reg);
              base_cur_reg <= pick(slip_dir, start_later_reg, pre_start_reg, start_earlier_reg);
            end
          end
        end
        default: begin
          state_reg <= IDLE;
        end
      endcase
    end
  end

  // head decision
  wire open_emit = opening ? emit_now : emit_reg;
  wire head_epoch = opening ? cfg_epoch : epoch_reg;
  wire [`MQR_TAG_ADV_W-1:0] advance = {1'b0, backoff_reg} - {{(`MQR_TAG_ADV_W - `MQR_TAG_SLIP_W) {slip_sf_reg[`MQR_TAG_SLIP_W-1]}}, slip_sf_reg};

  reg [`MQR_TAG_W-1:0] tag;
  always @(*) begin
    tag = {`MQR_TAG_W{1'b0}};
    `MQR_TAG_CTX(tag) = ctx_reg;
    `MQR_TAG_EPOCH(tag) = head_epoch;
    `MQR_TAG_SF(tag) = sf_num_reg;
    `MQR_TAG_SYM(tag) = sym_reg;
    `MQR_TAG_NSIZE(tag) = nsize;
    `MQR_TAG_CPEXT(tag) = cpext_reg;
    `MQR_TAG_SLIP(tag) = slip_sf_reg;
    `MQR_TAG_ADV(tag) = advance;
  end

  assign dec_emit = (opening || state_reg == OPEN) && open_emit;
  assign dec_first = opening;
  assign dec_last = closing;
  assign dec_token = closing && last_downlink;
  assign dec_freeze = opening && acq_sf_reg && (sym_reg == last_sym);
  assign dec_window = opening || (state_reg == OPEN);
  assign dec_tag = tag;
  assign dec_nsym = nsym_reg;
  assign dec_phase = phase_reg;

  assign start = starting;
  assign close = closing;
  assign apply_loop = loop_now;
  assign apply_cfo = cfo_now;
  assign acquired = closing && acq_sf_reg && end_of_subframe;
  assign sf_start = boundary && head_rx_en;
  assign slip = slip_reg;

  assign sf_req = sf_req_reg;
  assign sf_num = sf_num_reg;

  assign target = target_reg;
  assign base_cur = base_cur_reg;
  assign base_prev = base_prev_reg;
  assign cp_cur = symbol_cp(cpext_reg, sym_reg);
  assign cp_prev = symbol_cp(cpext_reg, prev_sym_reg);
  assign store_ok = acq_sf_reg;
  assign tail_ok_cur = acq_sf_reg && (sym_reg < last_sym);
  assign tail_ok_prev = acq_sf_reg && (prev_sym_reg < last_sym);
  assign rate_shift = shift;

  // the positions move in SYNC3 and SETUP3, so no head may leave the input
  // stage there: its distance to the target would be taken before the move
  assign hold = (state_reg == SYNC1) || (state_reg == SYNC2) || (state_reg == SYNC3)
      || (state_reg == GRANT) || (state_reg == SETUP1) || (state_reg == SETUP2)
      || (state_reg == SETUP3);
  assign receiving = (state_reg != IDLE);
  assign rate = rate_reg;

endmodule
