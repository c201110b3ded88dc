`include "mqr_defs.vh"

module mqr_ip_locate (
    input wire [`MQR_SC_W-1:0] sc,
    input wire [8:0] q,
    input wire [2:0] k0,
    input wire [6:0] nrb_m1,
    input wire [`MQR_CRS_IDX_W-1:0] m_last,
    input wire [9:0] half,
    output reg [`MQR_CRS_IDX_W-1:0] m,
    output reg signed [4:0] t,
    output reg d7
);

  reg [`MQR_SC_W-1:0] six_q;
  reg [2:0] r;
  reg above;
  reg signed [9:0] m_raw;
  reg signed [4:0] t_raw;
  reg signed [4:0] t_below;

  always @(*) begin
    six_q = {q, 2'b00} + {1'b0, q, 1'b0};
    r = sc[2:0] - six_q[2:0];
    above = (r >= k0);
    t_below = $signed({2'b00, r}) - $signed({2'b00, k0});

    // lower crs of the bracket
    if (above) begin
      m_raw = $signed({1'b0, q});
      t_raw = t_below;
    end else begin
      m_raw = $signed({1'b0, q}) - 10'sd1;
      t_raw = t_below + 5'sd6;
    end

    // band edges
    if (m_raw < 10'sd0) begin
      m = {`MQR_CRS_IDX_W{1'b0}};
      t = t_below;
    end else if (m_raw > $signed({2'b00, m_last})) begin
      m = m_last;
      t = t_raw + 5'sd6;
    end else begin
      m = m_raw[`MQR_CRS_IDX_W-1:0];
      t = t_raw;
    end

    // bracket across dc
    d7 = (m == {1'b0, nrb_m1});
    if (d7 && (sc >= {1'b0, half})) begin
      t = t + 5'sd1;
    end
  end

endmodule
