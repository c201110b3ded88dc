`include "mqr_defs.vh"

module mqr_trk_loop #(
    parameter integer STAT_W   = 20,
    parameter integer CP_SUM_W = 48
) (
    input wire clk,
    input wire rst_n,

    input wire                    cfg_input_en,
    input wire                    cfg_epoch,
    input wire [ `MQR_FREQ_W-1:0] cfg_freq_init,
    input wire [`MQR_SHIFT_W-1:0] cfg_freq_gain_p,
    input wire [`MQR_SHIFT_W-1:0] cfg_freq_gain_i,
    input wire [`MQR_SHIFT_W-1:0] cfg_time_gain_p,
    input wire [`MQR_SHIFT_W-1:0] cfg_time_gain_i,

    input wire                  stat_valid,
    input wire [`MQR_TAG_W-1:0] stat_tag,
    input wire [  2*STAT_W-1:0] stat_freq,
    input wire [  2*STAT_W-1:0] stat_time,

    input wire                cp_done,
    input wire [CP_SUM_W-1:0] cp_sum_i,
    input wire [CP_SUM_W-1:0] cp_sum_q,

    input wire start,
    input wire close,
    input wire apply_loop,
    input wire apply_cfo,
    input wire acquired,
    input wire sf_start,
    input wire window_fill,
    input wire [`MQR_SYM_W-1:0] window_fill_sym,

    output wire                   pend_ready,
    output wire [  `MQR_SF_W-1:0] pend_sf,
    output wire [ `MQR_SYM_W-1:0] pend_sym,
    output wire [            1:0] pend_slip,
    output wire                   cfo_ready,
    output wire [`MQR_FREQ_W-1:0] word,
    output wire [           15:0] timing
);

  localparam integer FW = `MQR_FREQ_W;
  localparam integer TW = 16;
  localparam integer CW = 24;
  localparam [1:0] ID_CP = 2'd0;
  localparam [1:0] ID_FREQ = 2'd1;
  localparam [1:0] ID_TIME = 2'd2;

  wire clear = !rst_n || !cfg_input_en || start;
  wire angles_done;

  // gain terms, switched off by a shift of 15
  function signed [FW-1:0] freq_term;
    input signed [FW-1:0] value;
    input [`MQR_SHIFT_W-1:0] gain;
    begin
      if (gain == 4'd15) begin
        freq_term = {FW{1'b0}};
      end else begin
        freq_term = value >>> gain;
      end
    end
  endfunction

  function signed [TW-1:0] time_term;
    input signed [TW-1:0] value;
    input [`MQR_SHIFT_W-1:0] gain;
    begin
      if (gain == 4'd15) begin
        time_term = {TW{1'b0}};
      end else begin
        time_term = value >>> gain;
      end
    end
  endfunction

  function signed [FW-1:0] sat_freq;
    input signed [FW+1:0] value;
    begin
      if (value > 8388607) begin
        sat_freq = 24'sh7fffff;
      end else if (value < -8388608) begin
        sat_freq = 24'sh800000;
      end else begin
        sat_freq = value[FW-1:0];
      end
    end
  endfunction

  function signed [TW-1:0] sat_time;
    input signed [TW+9:0] value;
    begin
      if (value > 32767) begin
        sat_time = 16'sh7fff;
      end else if (value < -32768) begin
        sat_time = 16'sh8000;
      end else begin
        sat_time = value[TW-1:0];
      end
    end
  endfunction

  // statistics capture
  // the whole tag is kept for its subframe, symbol, size, CP and slip fields
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`MQR_TAG_W-1:0] stat_tag_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [  2*STAT_W-1:0] stat_freq_reg;
  reg  [  2*STAT_W-1:0] stat_time_reg;
  reg                   freq_req_reg;
  reg                   time_req_reg;
  reg                   cp_req_reg;
  reg  [        CW-1:0] cp_x_reg;
  reg  [        CW-1:0] cp_y_reg;

  // statistics count only once the acquisition correction is in force, and
  // only while no window of the subframe up to their symbol took a fill
  reg                   acquired_reg;
  reg                   fill_seen_reg;
  reg  [`MQR_SYM_W-1:0] fill_sym_reg;

  wire [`MQR_SYM_W-1:0] stat_sym_in = `MQR_TAG_SYM(stat_tag);
  wire                  stat_current = `MQR_TAG_EPOCH(stat_tag) == cfg_epoch;
  wire                  stat_spoiled = fill_seen_reg && (fill_sym_reg <= stat_sym_in);
  wire                  stat_fresh = stat_valid && stat_current && acquired_reg && !stat_spoiled;

  always @(posedge clk) begin
    if (clear) begin
      acquired_reg  <= 1'b0;
      fill_seen_reg <= 1'b0;
      fill_sym_reg  <= {`MQR_SYM_W{1'b0}};
    end else begin
      if (acquired) begin
        acquired_reg <= 1'b1;
      end
      if (sf_start) begin
        fill_seen_reg <= 1'b0;
      end else if (window_fill && (!fill_seen_reg || window_fill_sym < fill_sym_reg)) begin
        fill_seen_reg <= 1'b1;
        fill_sym_reg  <= window_fill_sym;
      end
    end
  end

  // acquisition sum normalization
  reg                       cp_norm_valid_reg;
  reg signed [CP_SUM_W-1:0] cp_norm_i_reg;
  reg signed [CP_SUM_W-1:0] cp_norm_q_reg;

  function fits;
    input signed [CP_SUM_W-1:0] value;
    input integer shift;
    reg signed [CP_SUM_W-1:0] shifted;
    begin
      shifted = value >>> shift;
      fits = (shifted >= -8388608) && (shifted <= 8388607);
    end
  endfunction

  reg [4:0] cp_shift;
  integer s;
  always @(*) begin
    cp_shift = 5'd24;
    for (s = 24; s >= 0; s = s - 1) begin
      if (fits(cp_norm_i_reg, s) && fits(cp_norm_q_reg, s)) begin
        cp_shift = s[4:0];
      end
    end
  end

  // the high bits only repeat the sign once shifted
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CP_SUM_W-1:0] cp_shifted_i = cp_norm_i_reg >>> cp_shift;
  wire signed [CP_SUM_W-1:0] cp_shifted_q = cp_norm_q_reg >>> cp_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (clear) begin
      cp_norm_valid_reg <= 1'b0;
    end else begin
      cp_norm_valid_reg <= cp_done;
    end
  end

  always @(posedge clk) begin
    if (cp_done) begin
      cp_norm_i_reg <= cp_sum_i;
      cp_norm_q_reg <= cp_sum_q;
    end
    if (cp_norm_valid_reg) begin
      cp_x_reg <= cp_shifted_i[CW-1:0];
      cp_y_reg <= cp_shifted_q[CW-1:0];
    end
  end

  // angle requests, one per cycle
  wire issue_cp = cp_req_reg;
  wire issue_freq = !cp_req_reg && freq_req_reg;
  wire issue_time = !cp_req_reg && !freq_req_reg && time_req_reg;

  reg [CW-1:0] cordic_x;
  reg [CW-1:0] cordic_y;
  reg [   1:0] cordic_id;
  always @(*) begin
    if (issue_cp) begin
      cordic_x  = cp_x_reg;
      cordic_y  = cp_y_reg;
      cordic_id = ID_CP;
    end else if (issue_freq) begin
      cordic_x  = {{(CW - STAT_W) {stat_freq_reg[STAT_W-1]}}, stat_freq_reg[0+:STAT_W]};
      cordic_y  = {{(CW - STAT_W) {stat_freq_reg[2*STAT_W-1]}}, stat_freq_reg[STAT_W+:STAT_W]};
      cordic_id = ID_FREQ;
    end else begin
      cordic_x  = {{(CW - STAT_W) {stat_time_reg[STAT_W-1]}}, stat_time_reg[0+:STAT_W]};
      cordic_y  = {{(CW - STAT_W) {stat_time_reg[2*STAT_W-1]}}, stat_time_reg[STAT_W+:STAT_W]};
      cordic_id = ID_TIME;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      freq_req_reg <= 1'b0;
      time_req_reg <= 1'b0;
      cp_req_reg   <= 1'b0;
    end else begin
      if (stat_fresh) begin
        freq_req_reg <= 1'b1;
        time_req_reg <= 1'b1;
      end else begin
        if (issue_freq) begin
          freq_req_reg <= 1'b0;
        end
        if (issue_time) begin
          time_req_reg <= 1'b0;
        end
      end
      if (cp_norm_valid_reg) begin
        cp_req_reg <= 1'b1;
      end else if (issue_cp) begin
        cp_req_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (stat_fresh) begin
      stat_tag_reg  <= stat_tag;
      stat_freq_reg <= stat_freq;
      stat_time_reg <= stat_time;
    end
  end

  wire        angle_valid;
  wire [15:0] angle;
  wire [ 1:0] angle_id;

  mqr_trk_cordic #(
      .ID_W(2)
  ) u_cordic (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_cp || issue_freq || issue_time),
      .s_x    (cordic_x),
      .s_y    (cordic_y),
      .s_id   (cordic_id),
      .m_valid(angle_valid),
      .m_angle(angle),
      .m_id   (angle_id)
  );

  // angles back
  reg                 have_freq_reg;
  reg signed [  15:0] alpha_reg;
  reg                 cfo_ready_reg;
  reg signed [FW-1:0] cfo_next_reg;

  assign angles_done = angle_valid && angle_id == ID_TIME && have_freq_reg && !stat_fresh;

  always @(posedge clk) begin
    if (clear) begin
      have_freq_reg <= 1'b0;
      cfo_ready_reg <= 1'b0;
    end else begin
      if (stat_fresh || angles_done) begin
        have_freq_reg <= 1'b0;
      end else if (angle_valid && angle_id == ID_FREQ) begin
        have_freq_reg <= 1'b1;
      end
      if (angle_valid && angle_id == ID_CP) begin
        cfo_ready_reg <= 1'b1;
      end else if (apply_cfo) begin
        cfo_ready_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (angle_valid && angle_id == ID_FREQ) begin
      alpha_reg <= angle;
    end
    if (angle_valid && angle_id == ID_CP) begin
      cfo_next_reg <= {{(FW - 21) {angle[15]}}, angle, 5'd0};
    end
  end

  // error scaling constants
  wire [`MQR_SYM_W-1:0] stat_sym = `MQR_TAG_SYM(stat_tag_reg);
  wire [`MQR_NSIZE_W-1:0] stat_nsize = `MQR_TAG_NSIZE(stat_tag_reg);
  wire stat_cpext = `MQR_TAG_CPEXT(stat_tag_reg);

  reg [15:0] freq_scale;
  always @(*) begin
    if (stat_sym == 4'd0) begin
      freq_scale = 16'd0;
    end else if (stat_cpext) begin
      freq_scale = 16'd34953;
    end else if (stat_sym == 4'd7) begin
      freq_scale = 16'd40721;
    end else begin
      freq_scale = 16'd30615;
    end
  end

  reg [12:0] time_scale;
  always @(*) begin
    case (stat_nsize)
      `MQR_NSIZE_128: time_scale = 13'd341;
      `MQR_NSIZE_256: time_scale = 13'd683;
      `MQR_NSIZE_512: time_scale = 13'd1365;
      `MQR_NSIZE_1024: time_scale = 13'd2731;
      default: time_scale = 13'd5461;
    endcase
  end

  // loop update pipeline
  reg [6:0] step_valid_reg;
  reg signed [32:0] ef_prod_reg;
  reg signed [31:0] et_prod_reg;
  reg signed [FW-1:0] ef_reg;
  reg signed [TW-1:0] et_reg;
  reg signed [TW-1:0] e_reg;
  reg signed [FW-1:0] ef_i_term_reg;
  reg signed [FW-1:0] ef_p_term_reg;
  reg signed [TW-1:0] e_i_term_reg;
  reg signed [TW-1:0] e_p_term_reg;
  reg signed [FW+1:0] cf_part_reg;
  reg signed [TW+9:0] tm_part_reg;
  reg signed [FW-1:0] rf_next_reg;
  reg signed [FW-1:0] cf_next_reg;
  reg signed [TW-1:0] rt_next_reg;
  reg signed [TW-1:0] u_reg;
  reg signed [TW-1:0] tm_next_reg;
  reg [1:0] slip_next_reg;
  reg pend_ready_reg;

  reg signed [FW-1:0] rf_reg;
  reg signed [FW-1:0] cf_reg;
  reg signed [TW-1:0] rt_reg;
  reg signed [TW-1:0] tm_reg;
  reg signed [TW-1:0] ref_reg;
  reg have_ref_reg;
  reg signed [FW-1:0] cfo_reg;
  reg signed [FW-1:0] word_reg;
  reg close_reg;

  wire signed [`MQR_TAG_SLIP_W-1:0] stat_slip = `MQR_TAG_SLIP(stat_tag_reg);
  wire signed [16:0] neg_beta = -{angle[15], angle};

  always @(posedge clk) begin
    if (clear || stat_fresh) begin
      step_valid_reg <= 7'd0;
    end else begin
      step_valid_reg <= {step_valid_reg[5:0], angles_done};
    end
  end

  wire signed [TW+9:0] slip_offset = {{13{stat_slip[`MQR_TAG_SLIP_W-1]}}, stat_slip, 8'd0};

  // the window has taken the slips of the tag but not the fraction tm. Both
  // are removed from the error, because an error that kept tm would drive the
  // window to and fro around a static offset.
  wire signed [TW+9:0] loop_offset = slip_offset + {{10{tm_reg[TW-1]}}, tm_reg};

  // the first error after the start is the channel's own delay, which the
  // window keeps, so that the loop follows the drift and not the mean delay
  wire signed [TW-1:0] ref_value = have_ref_reg ? ref_reg : et_reg;
  wire signed [TW+9:0] et_offset = {{10{et_reg[TW-1]}}, et_reg} - {{10{ref_value[TW-1]}}, ref_value};

  // the fraction bits drop out after rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [32:0] ef_round = ef_prod_reg + 33'sd2048;
  wire signed [31:0] et_round = et_prod_reg + 32'sd2048;
  /* verilator lint_on UNUSEDSIGNAL */

  // the sums are exact before each saturation, so they are split over stages
  always @(posedge clk) begin
    // scaled errors
    if (angles_done) begin
      ef_prod_reg <= alpha_reg * $signed({1'b0, freq_scale});
      et_prod_reg <= neg_beta * $signed({1'b0, time_scale});
    end
    if (step_valid_reg[0]) begin
      ef_reg <= {{3{ef_round[32]}}, ef_round[32:12]};
      et_reg <= sat_time({{6{et_round[31]}}, et_round[31:12]});
    end

    // error against the loop's timing, and the frequency gain terms
    if (step_valid_reg[1]) begin
      e_reg         <= sat_time(et_offset - loop_offset);
      ef_i_term_reg <= freq_term(ef_reg, cfg_freq_gain_i);
      ef_p_term_reg <= freq_term(ef_reg, cfg_freq_gain_p);
    end

    // frequency integrator and the timing gain terms
    if (step_valid_reg[2]) begin
      rf_next_reg <= sat_freq(
          {{2{rf_reg[FW-1]}}, rf_reg} + {{2{ef_i_term_reg[FW-1]}}, ef_i_term_reg}
      );
      cf_part_reg <= {{2{cf_reg[FW-1]}}, cf_reg} + {{2{ef_p_term_reg[FW-1]}}, ef_p_term_reg};
      e_i_term_reg <= time_term(e_reg, cfg_time_gain_i);
      e_p_term_reg <= time_term(e_reg, cfg_time_gain_p);
    end

    // frequency state and timing integrator
    if (step_valid_reg[3]) begin
      cf_next_reg <= sat_freq(cf_part_reg + {{2{rf_next_reg[FW-1]}}, rf_next_reg});
      rt_next_reg <= sat_time(
          {{10{rt_reg[TW-1]}}, rt_reg} + {{10{e_i_term_reg[TW-1]}}, e_i_term_reg}
      );
      tm_part_reg <= {{10{tm_reg[TW-1]}}, tm_reg} + {{10{e_p_term_reg[TW-1]}}, e_p_term_reg};
    end
    if (step_valid_reg[4]) begin
      u_reg <= sat_time(tm_part_reg + {{10{rt_next_reg[TW-1]}}, rt_next_reg});
    end

    // whole-sample slip
    if (step_valid_reg[5]) begin
      if (u_reg >= 16'sd256) begin
        tm_next_reg   <= u_reg - 16'sd256;
        slip_next_reg <= 2'b01;
      end else if (u_reg <= -16'sd256) begin
        tm_next_reg   <= u_reg + 16'sd256;
        slip_next_reg <= 2'b11;
      end else begin
        tm_next_reg   <= u_reg;
        slip_next_reg <= 2'b00;
      end
    end
  end

  // pending update and the committed state
  always @(posedge clk) begin
    if (clear) begin
      pend_ready_reg <= 1'b0;
      rf_reg         <= {FW{1'b0}};
      cf_reg         <= {FW{1'b0}};
      rt_reg         <= {TW{1'b0}};
      tm_reg         <= {TW{1'b0}};
      ref_reg        <= {TW{1'b0}};
      have_ref_reg   <= 1'b0;
      cfo_reg        <= {FW{1'b0}};
      word_reg       <= cfg_freq_init;
      close_reg      <= 1'b0;
    end else begin
      close_reg <= close;
      if (stat_fresh) begin
        pend_ready_reg <= 1'b0;
      end else if (step_valid_reg[6]) begin
        pend_ready_reg <= 1'b1;
      end else if (apply_loop) begin
        pend_ready_reg <= 1'b0;
      end
      if (apply_loop) begin
        rf_reg <= rf_next_reg;
        cf_reg <= cf_next_reg;
        rt_reg <= rt_next_reg;
        tm_reg <= tm_next_reg;
      end
      if (apply_cfo) begin
        cfo_reg <= cfo_next_reg;
      end
      if (step_valid_reg[6] && !stat_fresh && !have_ref_reg) begin
        ref_reg      <= et_reg;
        have_ref_reg <= 1'b1;
      end
      if (close_reg) begin
        word_reg <= sat_freq({{2{cfg_freq_init[FW-1]}}, cfg_freq_init} + {{2{cfo_reg[FW-1]}}, cfo_reg}
            + {{2{cf_reg[FW-1]}}, cf_reg});
      end
    end
  end

  assign pend_ready = pend_ready_reg;
  assign pend_sf    = `MQR_TAG_SF(stat_tag_reg);
  assign pend_sym   = stat_sym;
  assign pend_slip  = slip_next_reg;
  assign cfo_ready  = cfo_ready_reg;
  assign word       = word_reg;
  assign timing     = tm_reg;

endmodule
