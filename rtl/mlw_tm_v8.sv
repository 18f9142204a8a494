// V8 build: 8 ports and 64 queues with the exact victim from a maximum tree.
module mlw_tm_v8
  import mlw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [7:0] s_axis_tvalid,
    output logic [7:0] s_axis_tready,
    input logic [7:0][BEAT_BITS-1:0] s_axis_tdata,
    input logic [7:0][BEAT_BYTES-1:0] s_axis_tkeep,
    input logic [7:0] s_axis_tlast,
    input logic [7:0][10:0] s_axis_tuser,
    output logic [7:0] m_axis_tvalid,
    input logic [7:0] m_axis_tready,
    output logic [7:0][BEAT_BITS-1:0] m_axis_tdata,
    output logic [7:0][BEAT_BYTES-1:0] m_axis_tkeep,
    output logic [7:0] m_axis_tlast,
    input logic [7:0] egress_pause,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr
);

  mlw_tm #(
      .NUM_PORTS   (8),
      .NUM_CLASSES (8),
      .NUM_CELLS   (4096),
      .EXACT_VICTIM(1'b1)
  ) u_tm (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .egress_pause (egress_pause),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

endmodule
