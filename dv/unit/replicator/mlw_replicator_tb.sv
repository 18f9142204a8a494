// Unit testbench of the replicator with a frame source that keeps the admission promise.
module mlw_replicator_tb;
  import mlw_pkg::*;

  parameter int unsigned NUM_PORTS = 16;
  parameter int unsigned NUM_CLASSES = 8;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned LATENCY = 2;  // hand-off cycle to first append cycle
  localparam class_id_t PROTECTED_CLASS = class_id_t'(NUM_CLASSES - 1);

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT PORTS
  logic ingress_replicator_valid_s1;
  replicate_t ingress_replicator_frame_s1;
  logic replicator_queue_append_valid;
  queue_id_t replicator_queue_append_queue;
  frame_desc_t replicator_queue_append_frame;
  logic replicator_admission_release_valid;
  logic replicator_admission_release_protected;

  mlw_replicator #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) dut (
      .clk                                   (clk),
      .rst_n                                 (rst_n),
      .ingress_replicator_valid_s1           (ingress_replicator_valid_s1),
      .ingress_replicator_frame_s1           (ingress_replicator_frame_s1),
      .replicator_queue_append_valid         (replicator_queue_append_valid),
      .replicator_queue_append_queue         (replicator_queue_append_queue),
      .replicator_queue_append_frame         (replicator_queue_append_frame),
      .replicator_admission_release_valid    (replicator_admission_release_valid),
      .replicator_admission_release_protected(replicator_admission_release_protected)
  );

  // TEST KNOBS
  string test_name = "replicator";
  int frames_total = 2000;
  int rate_percent = 30;
  int protected_percent = 25;
  int broadcast_percent = 20;
  int unicast_percent = 40;
  int resets = 0;
  bit finished = 1'b0;

  // FRAME MODEL
  class frame_c;
    replicate_t handoff;
    int pushed;  // cycle of the hand-off
    port_map_t left;  // copies not yet appended
  endclass

  frame_c pending[2][$];  // index 1: protected
  int in_flight[2];  // frames promised a FIFO slot and not yet returned
  int frames_sent = 0;
  int appends = 0;
  int releases = 0;
  int expected_appends = 0;
  int cycle = 0;
  int window_cycles = 0;
  int window_appends = 0;

  task automatic fail(string reason);
    $display("RESULT %s FAIL %s (cycle %0d)", test_name, reason, cycle);
    finished = 1'b1;
    $fatal(1, "%s", reason);
  endtask

  function automatic port_map_t pick_copies();
    port_map_t all = port_map_t'((1 << NUM_PORTS) - 1);
    port_map_t copies = '0;
    int choice = int'($urandom_range(0, 99));
    if (choice < unicast_percent) return port_map_t'(1) << $urandom_range(0, NUM_PORTS - 1);
    if (choice < unicast_percent + broadcast_percent) return all;
    while (copies == '0) copies = port_map_t'($urandom()) & all;
    return copies;
  endfunction

  function automatic bit eligible(frame_c frame);
    return frame.pushed <= cycle - int'(LATENCY);
  endfunction

  task automatic drive_source(bit allow);
    ingress_replicator_valid_s1 = 1'b0;
    ingress_replicator_frame_s1 = replicate_t'({$urandom(), $urandom()});
    if (allow && frames_sent < frames_total && int'($urandom_range(0, 99)) < rate_percent) begin
      bit is_protected = int'($urandom_range(0, 99)) < protected_percent;
      int fifo = int'(is_protected);
      if (in_flight[fifo] < int'(REPLICATOR_DEPTH)) begin
        frame_c frame = new();
        int copies;
        frame.handoff.class_id = is_protected ? PROTECTED_CLASS :
            class_id_t'($urandom_range(0, NUM_CLASSES - 2));
        frame.handoff.copies = pick_copies();
        copies = $countones(frame.handoff.copies);
        frame.handoff.frame.frame = cell_id_t'($urandom());
        frame.handoff.frame.cells = frame_cells_t'($urandom_range(1, MAX_FRAME_CELLS));
        frame.handoff.frame.bytes = frame_bytes_t'($urandom_range(1, MAX_FRAME_BYTES));
        frame.handoff.frame.multicast = copies > 1;
        frame.pushed = cycle;
        frame.left = frame.handoff.copies;
        pending[fifo].push_back(frame);
        in_flight[fifo]++;
        frames_sent++;
        expected_appends += copies;
        ingress_replicator_valid_s1 = 1'b1;
        ingress_replicator_frame_s1 = frame.handoff;
      end
    end
  endtask

  // Checks one cycle of appends against the pending frames.
  task automatic sample_appends();
    bit protected_waiting = pending[1].size() != 0 && eligible(pending[1][0]);
    bit other_waiting = pending[0].size() != 0 && eligible(pending[0][0]);
    if (protected_waiting || other_waiting) begin
      window_cycles++;
      window_appends += int'(replicator_queue_append_valid);
    end
    if (!replicator_queue_append_valid) begin
      if (protected_waiting || other_waiting) fail("no append while a frame waits");
      if (replicator_admission_release_valid) fail("release without an append");
      return;
    end
    begin
      int queue = int'(replicator_queue_append_queue);
      int port = queue / NUM_CLASSES;
      int class_id = queue % NUM_CLASSES;
      int fifo = int'(class_id == int'(PROTECTED_CLASS));
      frame_c frame;
      port_map_t lowest;
      if (queue >= NUM_PORTS * NUM_CLASSES) fail("append to a queue that does not exist");
      if (fifo == 0 && protected_waiting) fail("protected frame waited behind another class");
      if (pending[fifo].size() == 0)
        fail($sformatf("append to queue %0d with no frame pending", queue));
      frame  = pending[fifo][0];
      lowest = frame.left & ~(frame.left - 1'b1);
      if (class_id != int'(frame.handoff.class_id)) fail("append for the wrong class");
      if (port_map_t'(1) << port != lowest)
        fail($sformatf(
             "append to port %0d, expected the lowest remaining copy in %h", port, frame.left));
      if (replicator_queue_append_frame != frame.handoff.frame) fail("appended frame description");
      frame.left &= ~lowest;
      appends++;
      if (replicator_admission_release_valid != (frame.left == '0))
        fail("FIFO slot return does not match the last copy");
      if (frame.left == '0) begin
        if (replicator_admission_release_protected != (fifo == 1))
          fail("slot returned to the wrong FIFO");
        void'(pending[fifo].pop_front());
        in_flight[fifo]--;
        releases++;
      end
    end
  endtask

  task automatic run_cycle(bit allow);
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    #1;
    if (rst_n) sample_appends();
    drive_source(allow);
  endtask

  task automatic clear_model();
    for (int fifo = 0; fifo < 2; fifo++) begin
      pending[fifo].delete();
      in_flight[fifo] = 0;
    end
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    ingress_replicator_valid_s1 = 1'b0;
    clear_model();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  initial begin
    int seed;
    int idle;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("frames=%d", frames_total));
    void'($value$plusargs("rate=%d", rate_percent));
    void'($value$plusargs("protected=%d", protected_percent));
    void'($value$plusargs("broadcast=%d", broadcast_percent));
    void'($value$plusargs("unicast=%d", unicast_percent));
    void'($value$plusargs("resets=%d", resets));
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    ingress_replicator_valid_s1 = 1'b0;
    ingress_replicator_frame_s1 = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    apply_reset(3);

    for (int round = 0; round < resets; round++) begin
      repeat (int'($urandom_range(50, 500))) run_cycle(1'b1);
      apply_reset(int'($urandom_range(1, 4)));
    end

    frames_sent = 0;
    appends = 0;
    releases = 0;
    expected_appends = 0;
    window_cycles = 0;
    window_appends = 0;
    while (frames_sent < frames_total) run_cycle(1'b1);
    idle = 0;
    while (idle < 20) begin
      run_cycle(1'b0);
      idle = (pending[0].size() == 0 && pending[1].size() == 0) ? idle + 1 : 0;
    end

    if (appends != expected_appends)
      fail($sformatf("%0d appends, expected %0d", appends, expected_appends));
    if (releases != frames_total)
      fail($sformatf("%0d FIFO slots returned, expected %0d", releases, frames_total));
    $display("%s: %0d frames, %0d appends, %0d appends in %0d cycles with a frame waiting",
             test_name, frames_sent, appends, window_appends, window_cycles);
    $display("RESULT %s PASS", test_name);
    finished = 1'b1;
    $finish;
  end

  final begin
    if (!finished) $display("RESULT %s FAIL simulation stopped early", test_name);
  end

endmodule
