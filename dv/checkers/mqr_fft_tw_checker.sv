module mqr_fft_tw_checker #(
    parameter int DATA_W = 28,
    parameter int ACC_W  = 51,
    parameter int FRAC   = 20
) (
    input logic              clk,
    input logic              rst_n,
    input logic              valid,
    input logic [ ACC_W-1:0] acc_re,
    input logic [ ACC_W-1:0] acc_im,
    input logic              out_valid,
    input logic              out_clip,
    input logic [DATA_W-1:0] out_re,
    input logic [DATA_W-1:0] out_im
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // exact sum divided by 2^FRAC, rounded half to even
  function automatic logic signed [ACC_W-1:0] rounded(logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-1:0] floor_value = value >>> FRAC;
    logic [FRAC-1:0] rest = value[FRAC-1:0];
    logic [FRAC-1:0] half = 1 << (FRAC - 1);
    if (rest > half || (rest == half && floor_value[0])) begin
      return floor_value + 1;
    end
    return floor_value;
  endfunction

  function automatic bit fits(logic signed [ACC_W-1:0] value);
    return value >= -(64'sd1 <<< (DATA_W - 1)) && value < (64'sd1 <<< (DATA_W - 1));
  endfunction

  function automatic logic [DATA_W-1:0] clamp(logic signed [ACC_W-1:0] value);
    if (fits(value)) begin
      return value[DATA_W-1:0];
    end
    return value[ACC_W-1] ? {1'b1, {(DATA_W - 1) {1'b0}}} : {1'b0, {(DATA_W - 1) {1'b1}}};
  endfunction

  // a product is rounded once, and one that leaves the word saturates and is flagged
  a_product_rounds :
  assert property (valid |=> ##1 out_re == clamp(
      rounded($past(acc_re, 2))
  ) && out_im == clamp(
      rounded($past(acc_im, 2))
  ));
  a_product_flagged :
  assert property (valid && !(fits(
      rounded(acc_re)
  ) && fits(
      rounded(acc_im)
  )) |=> ##1 out_valid && out_clip);

endmodule

bind mqr_fft_tw mqr_fft_tw_checker #(
    .DATA_W(DATA_W),
    .ACC_W (ACC_W),
    .FRAC  (TW_FRAC)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (valid_reg[4]),
    .acc_re   (acc_re),
    .acc_im   (acc_im),
    .out_valid(out_valid),
    .out_clip (out_clip),
    .out_re   (out_re),
    .out_im   (out_im)
);
