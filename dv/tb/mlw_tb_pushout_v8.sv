module mlw_tb_pushout_v8;

  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned TUSER_W = 11;

  logic clk;
  logic rst_n;
  logic [NUM_PORTS-1:0] s_axis_tvalid;
  logic [NUM_PORTS-1:0] s_axis_tready;
  logic [NUM_PORTS-1:0][63:0] s_axis_tdata;
  logic [NUM_PORTS-1:0][7:0] s_axis_tkeep;
  logic [NUM_PORTS-1:0] s_axis_tlast;
  logic [NUM_PORTS-1:0][TUSER_W-1:0] s_axis_tuser;
  logic [NUM_PORTS-1:0] m_axis_tvalid;
  logic [NUM_PORTS-1:0] m_axis_tready;
  logic [NUM_PORTS-1:0][63:0] m_axis_tdata;
  logic [NUM_PORTS-1:0][7:0] m_axis_tkeep;
  logic [NUM_PORTS-1:0] m_axis_tlast;
  logic [NUM_PORTS-1:0] egress_pause;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // INTERNAL NETS
  localparam int unsigned NUM_QUEUES = NUM_PORTS * 8;

  logic pushout_valid;
  logic pushout_done;
  int pushout_queue;
  int queue_length[NUM_QUEUES];
  int queue_frames[NUM_QUEUES];
  logic dequeue_request_valid;
  int dequeue_request_queue;
  logic pushout_request_valid;
  int pushout_request_queue;
  logic dequeue_valid;
  logic dequeue_done;
  int dequeue_queue;

  assign pushout_valid = u_dut.u_tm.queue_admission_response_valid;
  assign pushout_done  = u_dut.u_tm.queue_admission_response_done;
  assign pushout_queue = int'(u_dut.u_tm.queue_admission_response_queue);
  assign dequeue_request_valid = u_dut.u_tm.egress_queue_dequeue_valid;
  assign dequeue_request_queue = int'(u_dut.u_tm.egress_queue_dequeue_queue);
  assign pushout_request_valid = u_dut.u_tm.admission_queue_pushout_valid;
  assign pushout_request_queue = int'(u_dut.u_tm.admission_queue_pushout_queue);
  assign dequeue_valid = u_dut.u_tm.queue_egress_response_valid;
  assign dequeue_done = u_dut.u_tm.queue_egress_response_done;
  assign dequeue_queue = int'(u_dut.u_tm.queue_egress_response_queue);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    assign queue_length[q] = int'(u_dut.u_tm.queue_length[q]);
    assign queue_frames[q] = int'(u_dut.u_tm.queue_frames[q]);
  end

  mlw_pushout_harness #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CLASSES(8),
    .NUM_CELLS(4096),
    .EXACT_VICTIM(1'b1),
    .BUILD_NAME("v8")
  ) u_harness (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tkeep(s_axis_tkeep),
    .s_axis_tlast(s_axis_tlast),
    .s_axis_tuser(s_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tkeep(m_axis_tkeep),
    .m_axis_tlast(m_axis_tlast),
    .egress_pause(egress_pause),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .pushout_valid(pushout_valid),
    .pushout_done(pushout_done),
    .pushout_queue(pushout_queue),
    .queue_length(queue_length),
    .queue_frames(queue_frames),
    .dequeue_request_valid(dequeue_request_valid),
    .dequeue_request_queue(dequeue_request_queue),
    .pushout_request_valid(pushout_request_valid),
    .pushout_request_queue(pushout_request_queue),
    .dequeue_valid(dequeue_valid),
    .dequeue_done(dequeue_done),
    .dequeue_queue(dequeue_queue)
  );

  mlw_tm_v8 u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tkeep(s_axis_tkeep),
    .s_axis_tlast(s_axis_tlast),
    .s_axis_tuser(s_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tkeep(m_axis_tkeep),
    .m_axis_tlast(m_axis_tlast),
    .egress_pause(egress_pause),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr)
  );

endmodule
