`include "mqr_defs.vh"

// every accepted LLR beat as one line of hex (tuser, tkeep, tlast, tdata), so
// that a netlist run can be compared with an RTL run of the same test and seed
module mqr_gl_llr_trace (
    input logic                       clk,
    input logic [               63:0] tdata,
    input logic [                7:0] tkeep,
    input logic                       tlast,
    input logic [`MQR_LLR_USER_W-1:0] tuser,
    input logic                       tvalid,
    input logic                       tready
);
  int file = 0;
  string path;

  initial
    if ($value$plusargs("llr_trace=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $error("cannot open %s", path);
    end

  always @(posedge clk)
    if (file != 0 && tvalid === 1'b1 && tready === 1'b1)
      $fdisplay(file, "%h %h %b %h", tuser, tkeep, tlast, tdata);

  final if (file != 0) $fclose(file);
endmodule

bind tb mqr_gl_llr_trace u_llr_trace (
    .clk   (clk),
    .tdata (m_axis_llr_tdata),
    .tkeep (m_axis_llr_tkeep),
    .tlast (m_axis_llr_tlast),
    .tuser (m_axis_llr_tuser),
    .tvalid(m_axis_llr_tvalid),
    .tready(m_axis_llr_tready)
);
