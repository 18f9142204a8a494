// Two builds of the whole block on one random stream of frames, register accesses and resets.
module mlw_tm_equiv_sim
  import ref_mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned NUM_CLASSES = 2,
    parameter int unsigned NUM_CELLS = 32,
    parameter bit EXACT_VICTIM = 1'b0,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned CLASS_BITS = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int unsigned TUSER_W = CLASS_BITS + NUM_PORTS
);

  logic clk = 1'b0;
  logic rst_n;
  logic [NUM_PORTS-1:0] s_axis_tvalid;
  logic [NUM_PORTS-1:0][BEAT_BITS-1:0] s_axis_tdata;
  logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] s_axis_tkeep;
  logic [NUM_PORTS-1:0] s_axis_tlast;
  logic [NUM_PORTS-1:0][TUSER_W-1:0] s_axis_tuser;
  logic [NUM_PORTS-1:0] m_axis_tready;
  logic [NUM_PORTS-1:0] egress_pause;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;

  logic [NUM_PORTS-1:0] ref_s_axis_tready;
  logic [NUM_PORTS-1:0] ref_m_axis_tvalid;
  logic [NUM_PORTS-1:0][BEAT_BITS-1:0] ref_m_axis_tdata;
  logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] ref_m_axis_tkeep;
  logic [NUM_PORTS-1:0] ref_m_axis_tlast;
  logic [APB_DATA_W-1:0] ref_prdata;
  logic ref_pready;
  logic ref_pslverr;
  logic [NUM_PORTS-1:0] rev_s_axis_tready;
  logic [NUM_PORTS-1:0] rev_m_axis_tvalid;
  logic [NUM_PORTS-1:0][BEAT_BITS-1:0] rev_m_axis_tdata;
  logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] rev_m_axis_tkeep;
  logic [NUM_PORTS-1:0] rev_m_axis_tlast;
  logic [APB_DATA_W-1:0] rev_prdata;
  logic rev_pready;
  logic rev_pslverr;

  ref_mlw_tm #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CLASSES (NUM_CLASSES),
      .NUM_CELLS   (NUM_CELLS),
      .EXACT_VICTIM(EXACT_VICTIM)
  ) u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(ref_s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(ref_m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (ref_m_axis_tdata),
      .m_axis_tkeep (ref_m_axis_tkeep),
      .m_axis_tlast (ref_m_axis_tlast),
      .egress_pause (egress_pause),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (ref_prdata),
      .pready       (ref_pready),
      .pslverr      (ref_pslverr)
  );

  rev_mlw_tm #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CLASSES (NUM_CLASSES),
      .NUM_CELLS   (NUM_CELLS),
      .EXACT_VICTIM(EXACT_VICTIM)
  ) u_rev (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(rev_s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(rev_m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (rev_m_axis_tdata),
      .m_axis_tkeep (rev_m_axis_tkeep),
      .m_axis_tlast (rev_m_axis_tlast),
      .egress_pause (egress_pause),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (rev_prdata),
      .pready       (rev_pready),
      .pslverr      (rev_pslverr)
  );

  // CLOCK
  always #5 clk = !clk;

  // Handshakes are sampled at the edge, and the next inputs are driven just after it.
  logic [NUM_PORTS-1:0] beat_taken;
  logic apb_done;

  always @(posedge clk) begin
    beat_taken <= s_axis_tvalid & ref_s_axis_tready;
    apb_done <= psel && penable && ref_pready;
  end

  // STIMULUS HELPERS
  function automatic bit chance(int unsigned per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  // Each seed draws its own load, sink speed, pause and register mix.
  int unsigned seed;
  int unsigned cycles;
  int unsigned load;
  int unsigned sink;
  int unsigned pause_rate;
  int unsigned apb_rate;
  int unsigned reset_rate;
  int unsigned multicast_rate;
  int unsigned long_rate;

  // INGRESS FRAMES
  int unsigned bytes_left[NUM_PORTS];
  logic [TUSER_W-1:0] frame_user[NUM_PORTS];
  bit frame_bad_keep[NUM_PORTS];

  task automatic start_frame(int unsigned port);
    int unsigned length;
    logic [NUM_PORTS-1:0] mask;
    length = chance(long_rate) ? 1 + $urandom % 2048 : 1 + $urandom % 256;
    if (chance(5)) length = 2049 + $urandom % 100;
    mask = NUM_PORTS'(1) << ($urandom % NUM_PORTS);
    if (chance(multicast_rate)) mask = NUM_PORTS'($urandom);
    if (chance(3)) mask = '0;
    bytes_left[port] = length;
    frame_user[port] = {CLASS_BITS'($urandom % NUM_CLASSES), mask};
    frame_bad_keep[port] = chance(3);
  endtask

  task automatic next_beat(int unsigned port);
    int unsigned count;
    if (bytes_left[port] == 0) start_frame(port);
    count = (bytes_left[port] >= BEAT_BYTES) ? BEAT_BYTES : bytes_left[port];
    s_axis_tvalid[port] = 1'b1;
    s_axis_tdata[port] = {$urandom, $urandom};
    s_axis_tuser[port] = frame_user[port];
    s_axis_tlast[port] = (bytes_left[port] <= BEAT_BYTES);
    s_axis_tkeep[port] = BEAT_BYTES'((1 << count) - 1);
    if (frame_bad_keep[port] && chance(200)) s_axis_tkeep[port] = BEAT_BYTES'($urandom);
    bytes_left[port] -= count;
  endtask

  task automatic drive_ingress();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n) begin
        s_axis_tvalid[port] = 1'b0;
        bytes_left[port] = 0;
      end else if (!s_axis_tvalid[port] || beat_taken[port]) begin
        s_axis_tvalid[port] = 1'b0;
        if (chance(load)) next_beat(port);
      end
    end
  endtask

  // REGISTER ACCESSES
  task automatic drive_apb();
    if (psel && !penable) begin
      penable = 1'b1;
    end else if (apb_done) begin
      psel = 1'b0;
      penable = 1'b0;
    end
    if (!psel && rst_n && chance(apb_rate)) begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = chance(500);
      pwdata = $urandom;
      case ($urandom % 8)
        0: begin
          paddr = 16'h0008;
          pwdata = 32'(!chance(200));
        end
        1: begin
          paddr = APB_ADDR_W'(16'h0040 + 4 * ($urandom % NUM_CLASSES));
          pwdata = chance(500) ? NUM_CELLS : $urandom % (NUM_CELLS + 1);
        end
        2, 3: begin
          paddr = APB_ADDR_W'(16'h0400 + 4 * ($urandom % NUM_QUEUES));
          pwdata = $urandom % (NUM_CELLS / 4 + 1);
        end
        4: begin
          paddr = APB_ADDR_W'(16'h0010 + 4 * ($urandom % 5));
          pwrite = 1'b0;
        end
        5: paddr = APB_ADDR_W'(16'h0800 + 4 * ($urandom % NUM_QUEUES));
        6: paddr = APB_ADDR_W'(16'h0C00 + 4 * ($urandom % NUM_QUEUES));
        default: paddr = APB_ADDR_W'(16'h1000 + 4 * ($urandom % NUM_QUEUES));
      endcase
    end
    if (!rst_n) begin
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  // COMPARE
  int unsigned differences;
  int unsigned frames_out;
  int unsigned slot_writes;
  int unsigned slot_drops;
  int unsigned pushouts;

  task automatic report(string what);
    differences++;
    if (differences <= 20) begin
      $display("DIFF cycle %0t seed %0d: %s", $time / 10, seed, what);
    end
  endtask

  always @(posedge clk) begin
    if (ref_s_axis_tready !== rev_s_axis_tready) report("s_axis_tready");
    if (ref_m_axis_tvalid !== rev_m_axis_tvalid) report("m_axis_tvalid");
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (ref_m_axis_tvalid[port] && (ref_m_axis_tdata[port] !== rev_m_axis_tdata[port]
          || ref_m_axis_tkeep[port] !== rev_m_axis_tkeep[port]
          || ref_m_axis_tlast[port] !== rev_m_axis_tlast[port])) begin
        report($sformatf("m_axis beat of port %0d", port));
      end
      if (ref_m_axis_tvalid[port] && m_axis_tready[port] && ref_m_axis_tlast[port]) frames_out++;
    end
    if (ref_pready !== rev_pready) report("pready");
    if (ref_pready && (ref_prdata !== rev_prdata || ref_pslverr !== rev_pslverr)) begin
      report($sformatf("APB read of %h: %h against %h", paddr, ref_prdata, rev_prdata));
    end
  end

  // The engine's own ports are compared too, to name the first cycle that differs.
  always @(posedge clk) begin
    if (u_ref.u_admission.admission_ingress_write_s1 !== u_rev.u_admission.admission_ingress_write_s1
        || u_ref.u_admission.admission_ingress_drop_s1 !== u_rev.u_admission.admission_ingress_drop_s1) begin
      report("admission write or drop");
    end
    if (u_ref.u_admission.ingress_admission_valid_s1
        && (u_ref.u_admission.admission_ingress_copies_s1 !== u_rev.u_admission.admission_ingress_copies_s1
        || u_ref.u_admission.admission_ingress_charge_s1 !== u_rev.u_admission.admission_ingress_charge_s1)) begin
      report("admission copies or charge");
    end
    if (u_ref.u_admission.admission_queue_pushout_valid !== u_rev.u_admission.admission_queue_pushout_valid
        || u_ref.u_admission.admission_queue_pushout_queue !== u_rev.u_admission.admission_queue_pushout_queue) begin
      report("admission pushout request");
    end
    if (u_ref.u_admission.admission_csr_held_cells !== u_rev.u_admission.admission_csr_held_cells
        || u_ref.u_admission.admission_csr_held_entries !== u_rev.u_admission.admission_csr_held_entries
        || u_ref.u_admission.admission_csr_max_queue !== u_rev.u_admission.admission_csr_max_queue
        || u_ref.u_admission.admission_csr_max_key !== u_rev.u_admission.admission_csr_max_key) begin
      report("admission status");
    end
    if (u_ref.u_admission.admission_csr_drop_valid !== u_rev.u_admission.admission_csr_drop_valid
        || (u_ref.u_admission.admission_csr_drop_valid
        && (u_ref.u_admission.admission_csr_drop_class !== u_rev.u_admission.admission_csr_drop_class
        || u_ref.u_admission.admission_csr_drop_copies !== u_rev.u_admission.admission_csr_drop_copies))) begin
      report("admission drop statistic");
    end
    if (u_ref.u_admission.ingress_admission_fire_s1) begin
      if (u_ref.u_admission.admission_ingress_write_s1) slot_writes++;
      if (u_ref.u_admission.admission_ingress_drop_s1) slot_drops++;
    end
    if (u_ref.u_admission.admission_queue_pushout_valid
        && u_ref.u_admission.queue_admission_pushout_ready) begin
      pushouts++;
    end
  end

  // RUN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    void'($urandom(seed));
    load = 300 + $urandom % 700;
    sink = 200 + $urandom % 800;
    pause_rate = $urandom % 20;
    apb_rate = 5 + $urandom % 100;
    reset_rate = $urandom % 2;
    multicast_rate = $urandom % 400;
    long_rate = $urandom % 1000;
    differences = 0;
    frames_out = 0;
    slot_writes = 0;
    slot_drops = 0;
    pushouts = 0;
    rst_n = 1'b0;
    s_axis_tvalid = '0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = '0;
    s_axis_tuser = '0;
    m_axis_tready = '0;
    egress_pause = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) bytes_left[port] = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      #1;
      if (chance(reset_rate) && chance(100)) rst_n = 1'b0;
      else if (!rst_n && chance(300)) rst_n = 1'b1;
      drive_ingress();
      drive_apb();
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        m_axis_tready[port] = chance(sink);
        if (chance(pause_rate)) egress_pause[port] = !egress_pause[port];
      end
    end
    if (differences == 0) begin
      $display("RESULT equiv block PASS seed %0d, %0d cycles, %0d frames out, %0d cells written, %0d dropped, %0d pushouts",
               seed, cycles, frames_out, slot_writes, slot_drops, pushouts);
    end else begin
      $display("RESULT equiv block FAIL seed %0d, %0d differences", seed, differences);
    end
    $finish;
  end

endmodule
