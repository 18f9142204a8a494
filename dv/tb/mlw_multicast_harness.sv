module mlw_multicast_harness
  import mlw_tb_pkg::*;
  import mlw_ref_model_pkg::*;
  import mlw_multicast_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned NUM_CELLS = 4096,
    parameter string BUILD_NAME = "v16",
    localparam int unsigned CLASS_BITS = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int unsigned TUSER_W = CLASS_BITS + NUM_PORTS
) (
    output logic clk,
    output logic rst_n,

    // INGRESS STREAMS
    output logic [NUM_PORTS-1:0] s_axis_tvalid,
    input logic [NUM_PORTS-1:0] s_axis_tready,
    output logic [NUM_PORTS-1:0][63:0] s_axis_tdata,
    output logic [NUM_PORTS-1:0][7:0] s_axis_tkeep,
    output logic [NUM_PORTS-1:0] s_axis_tlast,
    output logic [NUM_PORTS-1:0][TUSER_W-1:0] s_axis_tuser,

    // EGRESS STREAMS
    input logic [NUM_PORTS-1:0] m_axis_tvalid,
    output logic [NUM_PORTS-1:0] m_axis_tready,
    input logic [NUM_PORTS-1:0][63:0] m_axis_tdata,
    input logic [NUM_PORTS-1:0][7:0] m_axis_tkeep,
    input logic [NUM_PORTS-1:0] m_axis_tlast,
    output logic [NUM_PORTS-1:0] egress_pause,

    // APB
    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,

    // INTERNAL NETS, READ ONLY
    input logic append_valid,  // replicator_queue_append_valid
    input logic pushout_done,  // queue_admission_response_valid and done
    input int buffer_free_cells,
    input int queue_free_entries
);

  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int PROTECTED_CLASS = NUM_CLASSES - 1;
  localparam realtime CLOCK_PERIOD = 15.625ns;  // 64 MHz
  localparam real CLOCK_HZ = 64.0e6;
  localparam int ENTRY_HEADROOM = 2 * NUM_PORTS;
  localparam int TWO_COPY_PORTS = 3;  // ports 0 and 1
  localparam int SHARED_POOL_FRAMES = (NUM_CELLS - NUM_CELLS / 8) / 32;  // 2,048-byte frames
  localparam real APPEND_RATE_TARGET = 0.99;

  longint cycle;
  int reset_edges;
  logic in_reset;
  logic traffic_enable;
  logic armed;
  logic [NUM_PORTS-1:0] ingress_idle;
  logic [NUM_PORTS-1:0] pause_directed;
  int ingress_peak[NUM_PORTS];
  int egress_peak[NUM_PORTS];
  int stall_peak[NUM_PORTS];
  longint watchdog_limit;
  mlw_multicast_source source;
  int seed;
  string test;

  // Append rate window
  bit measuring;
  longint window_cycles;
  longint window_appends;
  longint window_pushouts;
  longint window_entries;
  int append_gap;
  int longest_append_gap;
  longint total_appends;
  longint total_pushouts;

  // CLOCK, PORTS AND APB
  mlw_tb_ports #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CLASSES (NUM_CLASSES),
      .CLOCK_PERIOD(CLOCK_PERIOD)
  ) u_ports (
      .clk(clk),
      .rst_n(rst_n),
      .in_reset(in_reset),
      .reset_edges(reset_edges),
      .armed(armed),
      .cycle(cycle),
      .traffic_enable(traffic_enable),
      .ingress_idle(ingress_idle),
      .ingress_peak(ingress_peak),
      .egress_peak(egress_peak),
      .stall_peak(stall_peak),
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
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  assign egress_pause = pause_directed;

  // FRAME SOURCE
  always @(posedge clk) if (source != null) source.refill();

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > watchdog_limit) fail($sformatf("watchdog expired at cycle %0d", cycle));
  end

  // POOL BOUNDS
  a_free_cells_bound :
  assert property (@(posedge clk) disable iff (in_reset) buffer_free_cells <= NUM_CELLS)
  else
    fail($sformatf(
         "buffer_free_cells %0d above %0d at cycle %0d", buffer_free_cells, NUM_CELLS, cycle));

  a_free_entries_bound :
  assert property (@(posedge clk) disable iff (in_reset) queue_free_entries <= NUM_CELLS)
  else
    fail($sformatf(
         "queue_free_entries %0d above %0d at cycle %0d", queue_free_entries, NUM_CELLS, cycle));

  // APPEND AND PUSHOUT COUNTS
  function automatic void count_cycle();
    if (!in_reset) begin
      if (append_valid) total_appends++;
      if (pushout_done) total_pushouts++;
    end
    if (!measuring) return;
    window_cycles++;
    window_entries += longint'(queue_free_entries);
    if (pushout_done) window_pushouts++;
    if (append_valid) append_gap = 0;
    else append_gap++;
    if (append_valid) window_appends++;
    if (append_gap > longest_append_gap) longest_append_gap = append_gap;
  endfunction

  always @(posedge clk) count_cycle();

  // A WATERMARK write loads the queue's current length, so a quiet queue can be measured.
  task automatic queue_length(input int q, output int length);
    u_ports.write_register(REG_WATERMARK + 4 * q, 0);
    u_ports.read_register(REG_WATERMARK + 4 * q, length);
  endtask

  function automatic int port_register(int port, int offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * port + offset;
  endfunction

  // COMMON STEPS
  task automatic release_reset();
    @(posedge clk);
    #(CLOCK_PERIOD * 0.4);
    rst_n = 1'b1;
    while (reset_edges < 3) @(posedge clk);
  endtask

  task automatic start_source();
    source.running = 1'b1;
    traffic_enable <= 1'b1;
  endtask

  task automatic wait_ingress_idle();
    source.running = 1'b0;
    repeat (4) @(posedge clk);
    while (ingress_idle != '1) @(posedge clk);
  endtask

  task automatic stop_and_drain();
    int quiet = 0;
    wait_ingress_idle();
    while (scoreboard.outstanding != 0 && quiet < 6000) begin
      @(posedge clk);
      if (|m_axis_tvalid) quiet = 0;
      else quiet++;
    end
    repeat (200) @(posedge clk);
  endtask

  task automatic start_window();
    window_cycles = 0;
    window_appends = 0;
    window_pushouts = 0;
    window_entries = 0;
    append_gap = 0;
    longest_append_gap = 0;
    measuring = 1'b1;
  endtask

  // Every missing copy is a drop or a pushout, and the buffer is empty again.
  task automatic check_statistics();
    scoreboard.close_out();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int drops;
      int pushouts;
      u_ports.read_register(REG_DROP_COUNT + 4 * q, drops);
      u_ports.read_register(REG_PUSHOUT_COUNT + 4 * q, pushouts);
      if (drops + pushouts != scoreboard.missing[q]) begin
        fail($sformatf(
             "queue %0d: DROP_COUNT %0d and PUSHOUT_COUNT %0d, but %0d copies never left",
             q,
             drops,
             pushouts,
             scoreboard.missing[q]
             ));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      u_ports.expect_read(port_register(p, REG_RX_FRAMES), scoreboard.rx_frames[p], 1'b0, $sformatf(
                          "RX_FRAMES[%0d]", p));
      u_ports.expect_read(port_register(p, REG_TX_FRAMES), scoreboard.tx_frames[p], 1'b0, $sformatf(
                          "TX_FRAMES[%0d]", p));
    end
    u_ports.expect_read(REG_FREE_CELLS, NUM_CELLS, 1'b0, "FREE_CELLS after the drain");
    u_ports.expect_read(REG_FREE_ENTRIES, NUM_CELLS, 1'b0, "FREE_ENTRIES after the drain");
    if (buffer_free_cells != NUM_CELLS) begin
      fail($sformatf("buffer_free_cells %0d after the drain", buffer_free_cells));
    end
  endtask

  function automatic int protected_missing();
    int sum = 0;
    for (int q = PROTECTED_CLASS; q < NUM_QUEUES; q += NUM_CLASSES) sum += scoreboard.missing[q];
    return sum;
  endfunction

  task automatic report_traffic(longint cycles);
    figure("copies sent", $sformatf(
           "%0d copies, %0d bytes, %0d copies missing",
           scoreboard.frames_out,
           scoreboard.bytes_out,
           scoreboard.missing_total()
           ));
    figure("appends and pushouts per cycle, whole test", $sformatf(
           "%.3f and %.3f over %0d cycles",
           real'(total_appends) / real'(cycles),
           real'(total_pushouts) / real'(cycles),
           cycles
           ));
    figure("cell write slots used per cycle", $sformatf(
           "%.3f", real'(scoreboard.cells_in) / real'(cycles)));
    figure("peak ingress MAC receive FIFO fill", $sformatf(
           "%0d of %0d beats", max_of(ingress_peak), setup.receive_fifo_beats));
    figure("peak egress MAC transmit FIFO fill", $sformatf("%0d beats", max_of(egress_peak)));
    figure("longest ingress tready stall under tvalid", $sformatf("%0d cycles", max_of(stall_peak)
           ));
  endtask

  function automatic int max_of(int values[NUM_PORTS]);
    int largest = 0;
    foreach (values[p]) if (values[p] > largest) largest = values[p];
    return largest;
  endfunction

  task automatic pass();
    $display("RESULT %s PASS", test_name);
    $finish;
  endtask

  // USE CASE 4
  // Every port sends broadcast, or half the ports random multicast, one or two cells a frame, so
  // the copies offered run several times above one append per cycle.
  task automatic test_fanout_rate(input int window, input bit mixed);
    real rate;
    longint start;
    longint sent_before;
    int first_free;
    watchdog_limit = longint'(window) + 200_000;

    // Eight ports offer only about 1.5 copies per cycle, and only with 64-byte frames
    source.set_all(FANOUT_BROADCAST, 64, (NUM_PORTS >= 16) ? 128 : 64, 0, PROTECTED_CLASS - 1);
    if (mixed) for (int p = 1; p < NUM_PORTS; p += 2) source.profile[p].fanout = FANOUT_RANDOM;
    start = cycle;
    start_source();

    // Pushout starts only at the pool's headroom, so the first one marks the overload
    while (total_pushouts == 0) begin
      @(posedge clk);
      if (cycle - start > 100_000) fail("no pushout in 100,000 cycles of overload");
    end
    first_free = queue_free_entries;
    figure("first pushout", $sformatf("cycle %0d, %0d free entries", cycle - start, first_free));
    repeat (2000) @(posedge clk);
    sent_before = scoreboard.frames_out;
    start_window();
    repeat (window) @(posedge clk);
    measuring = 1'b0;

    rate = real'(window_appends) / real'(window_cycles);
    figure("queue appends per cycle under overload", $sformatf(
           "%.4f (%.2f million per second at 64 MHz) over %0d cycles",
           rate,
           rate * CLOCK_HZ / 1.0e6,
           window_cycles
           ));
    figure("longest run of cycles without an append", $sformatf("%0d", longest_append_gap));
    figure("pushouts per cycle under overload", $sformatf(
           "%.4f", real'(window_pushouts) / real'(window_cycles)));
    figure("copies sent per cycle under overload", $sformatf(
           "%.4f", real'(scoreboard.frames_out - sent_before) / real'(window_cycles)));
    figure("mean free entries under overload", $sformatf(
           "%.1f", real'(window_entries) / real'(window_cycles)));

    stop_and_drain();
    check_statistics();
    report_traffic(cycle - start);
    if (rate < APPEND_RATE_TARGET) begin
      fail($sformatf(
           "%0d appends in %0d cycles of overload, %.2f million per second against 64",
           window_appends,
           window_cycles,
           rate * CLOCK_HZ / 1.0e6
           ));
    end
    pass();
  endtask

  // PUSHOUT OF A COPY WHILE ANOTHER COPY IS SENT
  // Port 0 is paused and holds the frame and a flood behind it. Port 1 is a slow plain sink, so
  // its copy is still leaving when the pool fills and port 0's copy is pushed out. Unicast
  // traffic to other ports then reuses every free cell while port 1 is still reading, so a cell
  // of the frame that was freed early would show in its data.
  task automatic test_pushout_while_sending(input int churn_cycles);
    mlw_frame frame;
    int frame_cells;
    int length_before;
    int length_after;
    int free_cells;
    int pushouts;
    int beats_left;
    watchdog_limit = 400_000;
    pause_directed <= 1;
    setup.sink_mode[1] = SINK_PLAIN;
    setup.plain_ready_percent = 1;
    frame = traffic.make_frame(2, FRAME_MAX_BYTES, 0, 'b11);
    frame_cells = cell_count(frame.length);
    traffic.add_directed(frame);
    source.running = 1'b1;
    traffic_enable <= 1'b1;
    while (!scoreboard.sending[1]) @(posedge clk);

    // Unicast flood into port 0 class 0, enough to fill the shared pool
    for (int p = 3; p < NUM_PORTS; p++) begin
      source.profile[p].fanout = FANOUT_FIXED;
      source.profile[p].mask = 1;
      source.profile[p].min_length = FRAME_MAX_BYTES;
      source.profile[p].max_length = FRAME_MAX_BYTES;
      source.profile[p].highest_class = 0;
      source.profile[p].frames_left = (NUM_CELLS / frame_cells + NUM_PORTS - 4) / (NUM_PORTS - 3);
    end
    while (!source.exhausted()) @(posedge clk);
    wait_ingress_idle();
    repeat (300) @(posedge clk);

    u_ports.read_register(REG_PUSHOUT_COUNT, pushouts);
    if (pushouts == 0) fail("the pool filled without a pushout from port 0's queue");
    if (frame.delivered[1] || !scoreboard.sending[1]) begin
      fail($sformatf("port 1 finished %s before the pushout was checked", frame_name(frame)));
    end

    // The pushed-out copy's cells stay while port 1 is still reading them
    queue_length(0, length_before);
    u_ports.read_register(REG_FREE_CELLS, free_cells);
    figure("port 0 queue and FREE_CELLS after the pushouts", $sformatf(
           "%0d cells and %0d, %0d copies pushed out", length_before, free_cells, pushouts));
    if (free_cells != NUM_CELLS - length_before - frame_cells) begin
      fail($sformatf(
           "FREE_CELLS %0d while port 1 sends %s, expected %0d less %0d queued and %0d in transit",
           free_cells,
           frame_name(
               frame
           ),
           NUM_CELLS,
           length_before,
           frame_cells
           ));
    end

    // Churn the free cells to ports 4 and up while port 1 is still reading
    for (int p = 3; p < NUM_PORTS; p++) begin
      source.profile[p].mask = 1 << (4 + p % (NUM_PORTS - 4));
      source.profile[p].min_length = 64;
      source.profile[p].lowest_class = 1;
      source.profile[p].highest_class = 1;
      source.profile[p].frames_left = -1;
    end
    start_source();
    repeat (churn_cycles) @(posedge clk);
    wait_ingress_idle();
    beats_left = beat_count(frame.length) - u_ports.g_port[1].u_egress_monitor.beat;
    figure("beats of the frame still to leave port 1 after the churn", $sformatf(
           "%0d of %0d", beats_left, beat_count(frame.length)));
    if (frame.delivered[1] || beats_left <= 2 * 8) begin
      fail($sformatf("port 1 sent %s too early for the churn to test its cells", frame_name(frame)
           ));
    end

    // Cells come back once the last copy is released
    while (!frame.delivered[1]) @(posedge clk);
    repeat (3000) @(posedge clk);
    queue_length(0, length_after);
    u_ports.read_register(REG_FREE_CELLS, free_cells);
    figure("port 0 queue and FREE_CELLS after port 1 sent the frame", $sformatf(
           "%0d cells and %0d", length_after, free_cells));
    if (free_cells != NUM_CELLS - length_after) begin
      fail($sformatf(
           "FREE_CELLS %0d after port 1 sent the frame, expected %0d less %0d queued",
           free_cells,
           NUM_CELLS,
           length_after
           ));
    end

    setup.plain_ready_percent = 60;
    setup.sink_mode[1] = SINK_MAC;
    pause_directed <= '0;
    stop_and_drain();
    check_statistics();
    if (!frame.missing[0]) fail($sformatf("%s was not pushed out of port 0", frame_name(frame)));
    report_traffic(cycle);
    pass();
  endtask

  // PROTECTED CLASS UNDER BROADCAST OVERLOAD
  task automatic test_broadcast_protected(input int cycles);
    int first = NUM_PORTS - 2;
    longint start;
    watchdog_limit = longint'(cycles) + 200_000;
    source.set_all(FANOUT_BROADCAST, 64, 512, 0, PROTECTED_CLASS - 1);
    for (int p = first; p < NUM_PORTS; p++) begin
      source.profile[p].fanout = FANOUT_FIXED;
      source.profile[p].mask = 1 << ((p == first) ? 3 : NUM_PORTS - 2);
      source.profile[p].lowest_class = PROTECTED_CLASS;
      source.profile[p].highest_class = PROTECTED_CLASS;
      source.profile[p].load_percent = 30;
    end
    start = cycle;
    start_source();
    repeat (cycles) @(posedge clk);
    stop_and_drain();
    check_statistics();
    report_traffic(cycle - start);
    figure("protected-class copies lost", $sformatf("%0d", protected_missing()));
    if (protected_missing() != 0) begin
      fail($sformatf(
           "%0d protected-class copies lost, first missing %s",
           protected_missing(),
           scoreboard.first_missing()
           ));
    end
    if (scoreboard.missing_total() == 0) fail("no copy of classes 0 to 6 was lost, so no overload");
    pass();
  endtask

  // FAN-OUT OVERLOAD
  task automatic test_fanout_overload(input int copies, input int cycles);
    longint start;
    watchdog_limit = longint'(cycles) + 200_000;
    source.set_all(FANOUT_COUNT, 64, 2000, 0, PROTECTED_CLASS);
    foreach (source.profile[p]) source.profile[p].copies = copies;
    foreach (setup.backpressure_percent[p]) setup.backpressure_percent[p] = (p % 4 == 1) ? 20 : 0;
    start = cycle;
    start_source();
    repeat (cycles) @(posedge clk);
    stop_and_drain();
    check_statistics();
    report_traffic(cycle - start);
    figure("buffer turnovers", $sformatf("%.1f", real'(scoreboard.cells_in) / real'(NUM_CELLS)));
    if (scoreboard.missing_total() == 0) fail("no copy was lost, so the buffer never filled");
    pass();
  endtask

  // TWO PAUSED PORTS HOLDING TWO-COPY FRAMES
  task automatic test_paused_two_copy(input int frames);
    mlw_model_event fill_events[$];
    mlw_ref_model exact;
    int lost;
    int exact_lost;
    int partial = 0;
    int whole = 0;
    int first_port = 2;
    int value;
    watchdog_limit = 400_000;
    pause_directed <= NUM_PORTS'(TWO_COPY_PORTS);
    for (int p = first_port; p < NUM_PORTS; p++) begin
      int share = frames / (NUM_PORTS - first_port);
      if (p - first_port < frames % (NUM_PORTS - first_port)) share++;
      source.profile[p].fanout = FANOUT_FIXED;
      source.profile[p].mask = TWO_COPY_PORTS;
      source.profile[p].min_length = FRAME_MAX_BYTES;
      source.profile[p].max_length = FRAME_MAX_BYTES;
      source.profile[p].highest_class = 0;
      source.profile[p].frames_left = share;
    end
    start_source();
    while (!source.exhausted()) @(posedge clk);
    wait_ingress_idle();
    repeat (300) @(posedge clk);
    u_ports.read_register(REG_MAX_QUEUE, value);
    figure("MAX_QUEUE with both ports paused", $sformatf(
           "queue %0d, key %0d", value & 'h7F, (value >> 16) & COUNT_MASK));
    fill_events = scoreboard.events;

    pause_directed <= '0;
    stop_and_drain();
    check_statistics();
    lost = scoreboard.missing_total();
    foreach (scoreboard.frames[key]) begin
      mlw_frame f = scoreboard.frames[key];
      if (f.missing == 0) continue;
      if (f.missing == f.dest) whole++;
      else partial++;
    end

    // Exact pushout on the same event order, on its own decisions
    exact = new(NUM_PORTS, NUM_CLASSES, NUM_CELLS, VICTIM_EXACT);
    exact.follow_observed = 1'b0;
    exact.run(fill_events);
    exact_lost = exact.pushouts + exact.dropped_copies;
    figure("copies lost", $sformatf(
           "%0d (%0d frames whole, %0d in part), exact pushout on the same events %0d",
           lost,
           whole,
           partial,
           exact_lost
           ));
    if (exact_lost == 0) fail("exact pushout lost nothing, so the pool never filled");
    if (lost > exact_lost + 2 || lost < exact_lost - 2) begin
      fail($sformatf(
           "%0d copies lost (%0d frames whole, %0d in part), exact pushout loses %0d",
           lost,
           whole,
           partial,
           exact_lost
           ));
    end
    pass();
  endtask

  // RESET UNDER MULTICAST TRAFFIC
  task automatic test_reset_multicast(input int cycles);
    int data;
    bit error;
    bit apb_done = 1'b0;
    longint start;
    watchdog_limit = 3 * longint'(cycles) + 100_000;
    source.set_all(FANOUT_RANDOM, 64, 1500, 0, PROTECTED_CLASS);
    start = cycle;
    start_source();
    repeat (cycles + rng_range(0, cycles / 2)) @(posedge clk);

    // Reset asserted between edges
    #(CLOCK_PERIOD * 0.3);
    rst_n = 1'b0;
    traffic_enable = 1'b0;
    source.running = 1'b0;
    figure("reset asserted", $sformatf(
           "cycle %0d, with %0d copies in flight", cycle, scoreboard.outstanding));
    scoreboard.reset_epoch(cycle);
    source.clear_queues();
    repeat (4) @(posedge clk);
    #(CLOCK_PERIOD * 0.4);
    rst_n = 1'b1;

    // A multicast frame per port, offered unpaced in the first cycle after reset
    traffic.paced = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      traffic.add_directed(traffic.make_frame(p, 64, PROTECTED_CLASS, source.pick_dest(p)));
    end
    @(posedge clk);
    @(posedge clk);
    traffic_enable <= 1'b1;
    @(posedge clk);
    fork
      begin
        u_ports.apb_read(REG_ID, data, error);
        apb_done = 1'b1;
      end
    join_none
    @(posedge clk);
    if (s_axis_tready != '1) begin
      fail($sformatf("s_axis_tready %0h in the first cycle after reset", s_axis_tready));
    end
    if (s_axis_tvalid != '1) fail("testbench: no beat offered in the first cycle after reset");
    if (m_axis_tready != '1 || m_axis_tvalid != '0) begin
      fail($sformatf(
           "egress in the first cycle after reset: tvalid %0h tready %0h",
           m_axis_tvalid,
           m_axis_tready
           ));
    end
    while (!apb_done) @(posedge clk);
    if (error || data != ID_VALUE) begin
      fail($sformatf(
           "APB read of ID set up in the first cycle after reset: %08h, PSLVERR %0b", data, error));
    end

    // Traffic again, and every copy after the reset is delivered or counted
    traffic.paced  = 1'b1;
    source.running = 1'b1;
    repeat (cycles) @(posedge clk);
    stop_and_drain();
    check_statistics();
    report_traffic(cycle - start);
    pass();
  endtask

  function automatic int rng_range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  // TEST SELECTION
  initial begin
    int cycles;
    rst_n = 1'b1;
    traffic_enable = 1'b0;
    pause_directed = '0;
    measuring = 1'b0;
    total_appends = 0;
    total_pushouts = 0;
    watchdog_limit = 1_000_000;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "none";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 0;
    test_name = {BUILD_NAME, "_", test};
    void'($urandom(seed));
    setup = new(NUM_PORTS);
    scoreboard = new(NUM_PORTS, NUM_CLASSES);
    traffic = new(NUM_PORTS, NUM_CLASSES, seed, scoreboard);
    source = new(NUM_PORTS, seed);
    $display("%s: seed %0d", test_name, seed);

    armed = 1'b0;
    #1;
    rst_n = 1'b0;

    // Random initial state can hide the first asynchronous edge, so the quiet-in-reset checks
    // start after one clock edge in reset.
    @(posedge clk);
    armed <= 1'b1;
    repeat (3) @(posedge clk);
    release_reset();

    case (test)
      "uc4_broadcast_rate": test_fanout_rate((cycles != 0) ? cycles : 20_000, 1'b0);
      "uc4_mixed_rate": test_fanout_rate((cycles != 0) ? cycles : 20_000, 1'b1);
      "pushout_while_sending": test_pushout_while_sending((cycles != 0) ? cycles : 6_000);
      "broadcast_protected": test_broadcast_protected((cycles != 0) ? cycles : 30_000);
      "fanout2_overload": test_fanout_overload(2, (cycles != 0) ? cycles : 40_000);
      "broadcast_overload": test_fanout_overload(NUM_PORTS, (cycles != 0) ? cycles : 40_000);
      "paused_two_copy": test_paused_two_copy(SHARED_POOL_FRAMES + 2);
      "reset_multicast": test_reset_multicast((cycles != 0) ? cycles : 8_000);
      default: fail($sformatf("no test named %s", test));
    endcase
  end

endmodule
