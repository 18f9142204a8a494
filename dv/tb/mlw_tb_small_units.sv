module mlw_tb_small_units
  import mlw_pkg::*;
  import mlw_ref_model_pkg::REG_DROP_COUNT;
  import mlw_ref_model_pkg::REG_PUSHOUT_COUNT;
  import mlw_ref_model_pkg::REG_PORT_BASE;
  import mlw_ref_model_pkg::REG_PORT_STRIDE;
;

  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned NUM_CLASSES = 2;
  localparam int unsigned NUM_CELLS = 32;
  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned TUSER_W = 5;
  localparam int EVENT_KINDS = 5;

  logic clk;
  logic rst_n;
  logic in_reset;
  longint cycle;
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

  // REGISTER BLOCK NETS
  // Inputs and configuration outputs of the register block inside mlw_tm, read only.
  int drop_class;
  int pushout_queue;
  int queue_length[NUM_QUEUES];
  int status_inputs[6];
  int class_limit[NUM_CLASSES];
  int quantum[NUM_CLASSES];
  int reserve[NUM_QUEUES];

  assign drop_class = int'(u_dut.admission_csr_drop_class);
  assign pushout_queue = int'(u_dut.queue_admission_response_queue);
  assign status_inputs[0] = int'(u_dut.buffer_free_cells);
  assign status_inputs[1] = int'(u_dut.queue_free_entries);
  assign status_inputs[2] = int'(u_dut.admission_csr_held_cells);
  assign status_inputs[3] = int'(u_dut.admission_csr_held_entries);
  assign status_inputs[4] = int'(u_dut.admission_csr_max_queue);
  assign status_inputs[5] = int'(u_dut.admission_csr_max_key);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    assign queue_length[q] = int'(u_dut.queue_length[q]);
    assign reserve[q] = int'(u_dut.csr_reserve[q]);
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    assign class_limit[c] = int'(u_dut.csr_class_limit[c]);
    assign quantum[c] = int'(u_dut.csr_quantum[c]);
  end

  // COUNTER LOAD
  // The testbench writes a statistics counter's flops directly, to reach the top of a 32-bit
  // counter without four billion events.
  logic deposit_request;
  int   deposit_address;
  int   deposit_value;

  always @(deposit_request) begin
    int q;
    if (deposit_address >= REG_DROP_COUNT && deposit_address < REG_DROP_COUNT + 4 * NUM_QUEUES) begin
      q = (deposit_address - REG_DROP_COUNT) / 4;
      u_dut.u_csr.u_statistics.drop_count[q/NUM_CLASSES][q%NUM_CLASSES] = deposit_value;
    end
    if (deposit_address >= REG_PUSHOUT_COUNT
        && deposit_address < REG_PUSHOUT_COUNT + 4 * NUM_QUEUES) begin
      q = (deposit_address - REG_PUSHOUT_COUNT) / 4;
      u_dut.u_csr.u_statistics.pushout_count[q/NUM_CLASSES][q%NUM_CLASSES] = deposit_value;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_load
    for (genvar k = 0; k < EVENT_KINDS; k++) begin : g_kind_load
      always @(deposit_request) begin
        if (deposit_address == REG_PORT_BASE + REG_PORT_STRIDE * p + 4 * k) begin
          u_dut.u_csr.u_statistics.g_port[p].g_kind[k].u_counter.count = deposit_value;
        end
      end
    end
  end

  // REPLICATOR
  logic   replicator_drained;
  longint replicator_frames;
  longint replicator_appends;
  longint replicator_protected_frames;
  longint replicator_overtakes;
  longint replicator_waiting_cycles;
  longint replicator_waiting_appends;

  mlw_replicator_monitor #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_replicator_monitor (
      .clk(clk),
      .in_reset(in_reset),
      .cycle(cycle),
      .handoff_valid(u_dut.ingress_replicator_valid_s1),
      .handoff(u_dut.ingress_replicator_frame_s1),
      .append_valid(u_dut.replicator_queue_append_valid),
      .append_queue(u_dut.replicator_queue_append_queue),
      .append_frame(u_dut.replicator_queue_append_frame),
      .release_valid(u_dut.replicator_admission_release_valid),
      .release_protected(u_dut.replicator_admission_release_protected),
      .drained(replicator_drained),
      .frames(replicator_frames),
      .appends(replicator_appends),
      .protected_frames(replicator_protected_frames),
      .protected_overtakes(replicator_overtakes),
      .waiting_cycles(replicator_waiting_cycles),
      .waiting_appends(replicator_waiting_appends)
  );

  mlw_units_harness #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_CELLS(NUM_CELLS),
      .EXACT_VICTIM(1'b0),
      .BUILD_NAME("small")
  ) u_harness (
      .clk(clk),
      .rst_n(rst_n),
      .in_reset(in_reset),
      .cycle(cycle),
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
      .rx_event(u_dut.ingress_csr_frame[NUM_PORTS-1:0]),
      .tx_event(u_dut.egress_csr_frame[NUM_PORTS-1:0]),
      .destination_event(u_dut.ingress_csr_error_destination[NUM_PORTS-1:0]),
      .length_event(u_dut.ingress_csr_error_length[NUM_PORTS-1:0]),
      .keep_event(u_dut.ingress_csr_error_keep[NUM_PORTS-1:0]),
      .drop_valid(u_dut.admission_csr_drop_valid),
      .drop_class(drop_class),
      .drop_copies(u_dut.admission_csr_drop_copies[NUM_PORTS-1:0]),
      .pushout_valid(u_dut.queue_admission_response_valid),
      .pushout_done(u_dut.queue_admission_response_done),
      .pushout_queue(pushout_queue),
      .queue_length(queue_length),
      .status_inputs(status_inputs),
      .pushout_enable(u_dut.csr_pushout_enable),
      .class_limit(class_limit),
      .quantum(quantum),
      .reserve(reserve),
      .deposit_request(deposit_request),
      .deposit_address(deposit_address),
      .deposit_value(deposit_value),
      .replicator_drained(replicator_drained),
      .replicator_appends(replicator_appends),
      .replicator_frames(replicator_frames),
      .replicator_waiting_cycles(replicator_waiting_cycles),
      .replicator_waiting_appends(replicator_waiting_appends),
      .replicator_protected_frames(replicator_protected_frames),
      .replicator_overtakes(replicator_overtakes)
  );

  mlw_tm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_CELLS(NUM_CELLS),
      .EXACT_VICTIM(1'b0)
  ) u_dut (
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
