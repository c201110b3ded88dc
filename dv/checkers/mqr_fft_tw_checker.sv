module mqr_fft_tw_checker #(
    parameter int DATA_W   = 24,
    parameter int SCALED_W = 27
) (
    input logic                clk,
    input logic                rst_n,
    input logic                valid,
    input logic [SCALED_W-1:0] acc_re_scaled,
    input logic [SCALED_W-1:0] acc_im_scaled,
    input logic                out_valid,
    input logic                out_clip,
    input logic [  DATA_W-1:0] out_re,
    input logic [  DATA_W-1:0] out_im
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic bit fits(logic [SCALED_W-1:0] value);
    logic [SCALED_W-1:0] top = value >> (DATA_W - 1);
    return (top == '0) || (top == {SCALED_W{1'b1}} >> (DATA_W - 1));
  endfunction

  function automatic logic [DATA_W-1:0] clamp(logic [SCALED_W-1:0] value);
    if (fits(value)) begin
      return value[DATA_W-1:0];
    end
    return value[SCALED_W-1] ? {1'b1, {(DATA_W - 1) {1'b0}}} : {1'b0, {(DATA_W - 1) {1'b1}}};
  endfunction

  // a product that leaves the word saturates and is flagged
  a_product_saturates :
  assert property (valid |=> out_re == clamp(
      $past(acc_re_scaled)
  ) && out_im == clamp(
      $past(acc_im_scaled)
  ));
  a_product_flagged :
  assert property (valid && !(fits(
      acc_re_scaled
  ) && fits(
      acc_im_scaled
  )) |=> out_valid && out_clip);

endmodule

bind mqr_fft_tw mqr_fft_tw_checker #(
    .DATA_W  (DATA_W),
    .SCALED_W(DATA_W + 3)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (valid_reg[5]),
    .acc_re_scaled(acc_re_scaled_reg),
    .acc_im_scaled(acc_im_scaled_reg),
    .out_valid    (out_valid),
    .out_clip     (out_clip),
    .out_re       (out_re),
    .out_im       (out_im)
);
