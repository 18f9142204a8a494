module mlw_tb_harness
  import mlw_tb_pkg::*;
  import mlw_ref_model_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned NUM_CLASSES = 8,
  parameter int unsigned NUM_CELLS = 4096,
  parameter bit EXACT_VICTIM = 1'b0,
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
  input logic pslverr
);

  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam realtime CLOCK_PERIOD = 15.625ns;  // 64 MHz
  localparam int PROTECTED_RESERVE = NUM_CELLS / (8 * NUM_PORTS);
  localparam int BUILD_VALUE = (int'(EXACT_VICTIM) << 31) | (NUM_CELLS << 16) | (NUM_CLASSES << 8)
      | NUM_PORTS;

  longint cycle;
  int reset_edges;
  logic in_reset;
  logic traffic_enable;
  logic armed;
  logic [NUM_PORTS-1:0] ingress_idle;
  logic [NUM_PORTS-1:0] pause_directed;
  logic [NUM_PORTS-1:0] pause_random;
  int ingress_peak[NUM_PORTS];
  int egress_peak[NUM_PORTS];
  int stall_peak[NUM_PORTS];
  longint watchdog_limit;
  mlw_ref_model model;
  mlw_random rng;
  int seed;
  string test;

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

  // PAUSE
  initial pause_random = '0;

  always @(posedge clk) begin
    if (setup.pause_random) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pause_random[p] && rng.next32() % setup.pause_on_mean == 0) pause_random[p] <= 1'b0;
        if (!pause_random[p] && rng.next32() % setup.pause_off_mean == 0) pause_random[p] <= 1'b1;
      end
    end else begin
      pause_random <= '0;
    end
  end

  assign egress_pause = pause_directed | pause_random;

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > watchdog_limit) fail($sformatf("watchdog expired at cycle %0d", cycle));
  end

  // REGISTER ADDRESSES
  function automatic int port_register(int port, int offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * port + offset;
  endfunction

  function automatic int reset_reserve(int q);
    return (q % NUM_CLASSES == NUM_CLASSES - 1) ? PROTECTED_RESERVE : 0;
  endfunction

  // COMMON STEPS
  task automatic release_reset();
    @(posedge clk);
    #(CLOCK_PERIOD * 0.4);
    rst_n = 1'b1;
    while (reset_edges < 3) @(posedge clk);
  endtask

  task automatic start_traffic();
    traffic.running = 1'b1;
    traffic_enable <= 1'b1;
  endtask

  task automatic stop_and_drain();
    int quiet = 0;
    traffic.running = 1'b0;
    repeat (4) @(posedge clk);
    while (ingress_idle != '1) @(posedge clk);
    while (scoreboard.outstanding != 0 && quiet < 6000) begin
      @(posedge clk);
      if (|m_axis_tvalid) quiet = 0;
      else quiet++;
    end
    repeat (200) @(posedge clk);
  endtask

  // Statistics must match what the ports saw, and the buffer must be empty again.
  task automatic check_statistics();
    int value;
    scoreboard.close_out();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int drops;
      int pushouts;
      bit error;
      u_ports.apb_read(REG_DROP_COUNT + 4 * q, drops, error);
      u_ports.apb_read(REG_PUSHOUT_COUNT + 4 * q, pushouts, error);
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
      u_ports.expect_read(port_register(p, REG_RX_FRAMES), scoreboard.rx_frames[p], 1'b0,
                          $sformatf("RX_FRAMES[%0d]", p));
      u_ports.expect_read(port_register(p, REG_TX_FRAMES), scoreboard.tx_frames[p], 1'b0,
                          $sformatf("TX_FRAMES[%0d]", p));
      u_ports.expect_read(port_register(p, REG_ERROR_DEST), scoreboard.error_dest[p], 1'b0,
                          $sformatf("ERROR_DEST[%0d]", p));
      u_ports.expect_read(port_register(p, REG_ERROR_LENGTH), scoreboard.error_length[p], 1'b0,
                          $sformatf("ERROR_LENGTH[%0d]", p));
      u_ports.expect_read(port_register(p, REG_ERROR_KEEP), scoreboard.error_keep[p], 1'b0,
                          $sformatf("ERROR_KEEP[%0d]", p));
    end
    u_ports.sample_register(REG_FREE_CELLS, value);
    if (value != NUM_CELLS) fail($sformatf("FREE_CELLS reads %0d after the drain", value));
    u_ports.sample_register(REG_FREE_ENTRIES, value);
    if (value != NUM_CELLS) fail($sformatf("FREE_ENTRIES reads %0d after the drain", value));
    u_ports.sample_register(REG_HELD_CELLS, value);
    u_ports.sample_register(REG_HELD_ENTRIES, value);
    u_ports.sample_register(REG_MAX_QUEUE, value);
  endtask

  // Replay the ports' events through the model, following timing-dependent outcomes.
  task automatic check_model(input bit expect_no_loss);
    int fates[longint];
    scoreboard.observed_fates(fates);
    model.observed = fates;
    model.follow_observed = 1'b1;
    model.length_margin = cell_count(traffic.max_length) + 8;
    model.run(scoreboard.events);
    if (model.failures.size() != 0) begin
      foreach (model.failures[i]) if (i < 20) $display("model: %s", model.failures[i]);
      fail($sformatf("model: %s (%0d findings)", model.failures[0], model.failures.size()));
    end
    if (expect_no_loss && (model.uncertain_decisions != 0 || model.dropped_copies != 0)) begin
      fail($sformatf(
           "model: %0d admission decisions came within the timing margin, so loss is not ruled out",
           model.uncertain_decisions
           ));
    end
  endtask

  task automatic check_no_loss();
    if (scoreboard.missing_total() != 0) begin
      fail($sformatf(
           "%0d copies never left, first %s", scoreboard.missing_total(), scoreboard.first_missing()
           ));
    end
  endtask

  task automatic report_traffic(longint cycles);
    real seconds = real'(cycles) * CLOCK_PERIOD / 1s;
    int  peak_in = 0;
    int  peak_out = 0;
    int  peak_stall = 0;
    foreach (ingress_peak[p]) begin
      if (ingress_peak[p] > peak_in) peak_in = ingress_peak[p];
      if (egress_peak[p] > peak_out) peak_out = egress_peak[p];
      if (stall_peak[p] > peak_stall) peak_stall = stall_peak[p];
    end
    figure("frames sent", $sformatf(
           "%0d copies, %0d bytes", scoreboard.frames_out, scoreboard.bytes_out));
    figure("cell write slots used per cycle", $sformatf(
           "%.3f", real'(scoreboard.cells_in) / real'(cycles)));
    figure("cell read slots used per cycle", $sformatf(
           "%.3f", real'(scoreboard.cells_out) / real'(cycles)));
    figure("mean egress rate per port", $sformatf(
           "%.3f Gb/s", 8.0 * real'(scoreboard.bytes_out) / seconds / real'(NUM_PORTS) / 1.0e9));
    figure("egress tlast to next first beat, next frame queued", scoreboard.gap.text());
    figure("egress gaps above 24 cycles", $sformatf("%0d", scoreboard.long_gaps));
    figure("ingress tlast to egress first beat, idle port", scoreboard.idle_latency.text());
    figure("ingress tlast to egress first beat, all frames", scoreboard.latency.text());
    figure("peak ingress MAC receive FIFO fill", $sformatf(
           "%0d of %0d beats", peak_in, setup.receive_fifo_beats));
    figure("peak egress MAC transmit FIFO fill", $sformatf("%0d beats", peak_out));
    figure("longest ingress tready stall under tvalid", $sformatf("%0d cycles", peak_stall));
  endtask

  task automatic pass();
    $display("RESULT %s PASS", test_name);
    $finish;
  endtask

  // USE CASE 1 AND CUT-THROUGH SINKS
  task automatic test_line_rate(input int cycles, input mlw_sink_mode_e mode);
    longint start;
    foreach (setup.sink_mode[p]) setup.sink_mode[p] = mode;
    setup.check_egress_gap = 1'b1;
    traffic.dest_mode = DEST_PERMUTATION;
    watchdog_limit = longint'(cycles) + 100_000;
    start = cycle;
    start_traffic();
    repeat (cycles) @(posedge clk);
    stop_and_drain();
    check_statistics();
    check_no_loss();
    check_model(1'b1);
    report_traffic(cycle - start);
    pass();
  endtask

  // RANDOM BACKPRESSURE AND PAUSE
  task automatic test_backpressure_pause(input int cycles);
    longint start;
    foreach (setup.sink_mode[p]) begin
      setup.sink_mode[p] = (p % 2 == 0) ? SINK_MAC : SINK_PLAIN;
      setup.backpressure_percent[p] = 30;
    end
    setup.pause_random = 1'b1;
    traffic.dest_mode = DEST_RANDOM_UNICAST;
    traffic.load_percent = 40;
    watchdog_limit = longint'(cycles) + 100_000;
    start = cycle;
    start_traffic();
    repeat (cycles) @(posedge clk);
    setup.pause_random = 1'b0;
    stop_and_drain();
    check_statistics();
    check_no_loss();
    check_model(1'b1);
    report_traffic(cycle - start);
    pass();
  endtask

  // INGRESS ERRORS
  task automatic add_error_frames(int port);
    int dest = 1 << ((port + 1) % NUM_PORTS);
    int class_id = port % NUM_CLASSES;
    mlw_frame f;

    // Good frames around every fault show that the port recovers
    traffic.add_directed(traffic.make_frame(port, 64, class_id, dest));
    f = traffic.make_frame(port, 100, class_id, 0);
    f.intended_error = ERR_DEST;
    traffic.add_directed(f);
    traffic.add_directed(traffic.make_frame(port, 200, class_id, dest));
    f = traffic.make_frame(port, 2049, class_id, dest);
    f.intended_error = ERR_LENGTH;
    traffic.add_directed(f);
    traffic.add_directed(traffic.make_frame(port, 2048, class_id, dest));
    f = traffic.make_frame(port, 2056, class_id, dest);
    f.intended_error = ERR_LENGTH;
    traffic.add_directed(f);
    f = traffic.make_frame(port, 3000, class_id, dest);
    f.intended_error = ERR_LENGTH;
    f.keep_fault_beat = 300;
    f.keep_fault_value = 8'h0F;
    traffic.add_directed(f);
    traffic.add_directed(traffic.make_frame(port, 8, class_id, dest));

    // Keep faults on the last beat: zero, a gap, a high bit, all but bit 0
    for (int i = 0; i < 4; i++) begin
      logic [7:0] faults[4] = '{8'h00, 8'h05, 8'h80, 8'hFE};
      f = traffic.make_frame(port, 69 + i, class_id, dest);
      f.intended_error = ERR_KEEP;
      f.keep_fault_beat = 8;
      f.keep_fault_value = faults[i];
      traffic.add_directed(f);
      traffic.add_directed(traffic.make_frame(port, 61 + i, class_id, dest));
    end

    // Keep faults on a beat without tlast
    f = traffic.make_frame(port, 200, class_id, dest);
    f.intended_error = ERR_KEEP;
    f.keep_fault_beat = 3;
    f.keep_fault_value = 8'h0F;
    traffic.add_directed(f);
    f = traffic.make_frame(port, 200, class_id, dest);
    f.intended_error = ERR_KEEP;
    f.keep_fault_beat = 5;
    f.keep_fault_value = 8'h00;
    traffic.add_directed(f);
    f = traffic.make_frame(port, 2100, class_id, dest);
    f.intended_error = ERR_KEEP;
    f.keep_fault_beat = 2;
    f.keep_fault_value = 8'h7F;
    traffic.add_directed(f);

    // Two faults on the first beat count under destination
    f = traffic.make_frame(port, 300, class_id, 0);
    f.intended_error = ERR_DEST;
    f.keep_fault_beat = 0;
    f.keep_fault_value = 8'h7F;
    traffic.add_directed(f);
    traffic.add_directed(traffic.make_frame(port, 1500, class_id, dest));
    traffic.add_directed(traffic.make_frame(port, 64, class_id, dest));
  endtask

  task automatic test_ingress_errors();
    longint start;
    watchdog_limit = 200_000;
    for (int p = 0; p < NUM_PORTS; p++) add_error_frames(p);
    start = cycle;
    traffic_enable <= 1'b1;
    stop_and_drain();
    check_statistics();
    check_no_loss();
    check_model(1'b1);

    // A write clears a counter
    u_ports.expect_write(port_register(0, REG_ERROR_KEEP), 32'hFFFF_FFFF, 1'b0, "ERROR_KEEP[0]");
    u_ports.expect_read(port_register(0, REG_ERROR_KEEP), 0, 1'b0, "ERROR_KEEP[0] after clear");
    figure("errored frames", $sformatf("%0d, counted per port and kind", scoreboard.errored_total));
    report_traffic(cycle - start);
    pass();
  endtask

  // TAIL DROP
  task automatic test_tail_drop(input int cycles);
    int free_at_full;
    int held_at_full;
    int value;
    longint start;
    watchdog_limit = longint'(cycles) + 200_000;
    u_ports.expect_write(REG_CONTROL, 0, 1'b0, "CONTROL");
    pause_directed <= '1;
    traffic.dest_mode = DEST_RANDOM_UNICAST;
    start = cycle;
    start_traffic();
    repeat (cycles) @(posedge clk);
    traffic.running = 1'b0;
    while (ingress_idle != '1) @(posedge clk);
    repeat (300) @(posedge clk);

    // Status at full, for the model to check
    u_ports.sample_register(REG_FREE_CELLS, free_at_full);
    u_ports.sample_register(REG_HELD_CELLS, held_at_full);
    u_ports.sample_register(REG_FREE_ENTRIES, value);
    u_ports.sample_register(REG_HELD_ENTRIES, value);
    u_ports.sample_register(REG_MAX_QUEUE, value);

    pause_directed <= '0;
    stop_and_drain();
    check_statistics();
    check_model(1'b0);
    if (scoreboard.missing_total() == 0) fail("no copy was dropped, so the buffer never filled");
    figure("copies dropped by tail drop", $sformatf(
           "%0d of %0d",
           scoreboard.missing_total(),
           longint'(scoreboard.missing_total()) + scoreboard.frames_out
           ));
    figure("FREE_CELLS and HELD_CELLS at full", $sformatf("%0d and %0d", free_at_full, held_at_full
           ));
    figure("model admission decisions", $sformatf(
           "%0d first cells, %0d of them within the timing margin, %0d later cells within it",
           model.decisions,
           model.uncertain_first,
           model.uncertain_decisions - model.uncertain_first
           ));
    report_traffic(cycle - start);
    pass();
  endtask

  // RESET UNDER TRAFFIC
  task automatic test_reset_traffic(input int cycles);
    int data;
    bit error;
    bit apb_done = 1'b0;
    longint start;
    watchdog_limit = 3 * longint'(cycles) + 100_000;
    traffic.dest_mode = DEST_PERMUTATION;
    start = cycle;
    start_traffic();
    repeat (cycles + rng.range(0, cycles / 2)) @(posedge clk);

    // Reset alone, asserted between edges
    #(CLOCK_PERIOD * 0.3);
    rst_n = 1'b0;
    traffic_enable = 1'b0;
    figure("reset asserted", $sformatf(
           "cycle %0d, with %0d copies in flight", cycle, scoreboard.outstanding));
    scoreboard.reset_epoch(cycle);
    repeat (4) @(posedge clk);
    #(CLOCK_PERIOD * 0.4);
    rst_n = 1'b1;

    // One 64-byte frame per port, offered in the first cycle after reset
    traffic.running = 1'b0;
    traffic.paced = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      traffic.add_directed(traffic.make_frame(p, 64, NUM_CLASSES - 1, 1 << traffic.permutation[p]));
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

    // Traffic again, then everything after the reset must arrive
    traffic.paced = 1'b1;
    traffic.running = 1'b1;
    repeat (cycles) @(posedge clk);
    stop_and_drain();
    check_statistics();
    check_no_loss();
    check_model(1'b1);
    report_traffic(cycle - start);
    pass();
  endtask

  // REGISTERS
  typedef struct {
    bit write;
    int addr;
    int data;
    bit error;
    string name;
  } register_step_t;

  register_step_t steps[$];

  function automatic void step_read(int addr, int expected, bit error, string name);
    steps.push_back('{1'b0, addr, expected, error, name});
  endfunction

  function automatic void step_write(int addr, int data, bit error, string name);
    steps.push_back('{1'b1, addr, data, error, name});
  endfunction

  task automatic run_steps();
    foreach (steps[i]) begin
      if (steps[i].write) begin
        u_ports.expect_write(steps[i].addr, steps[i].data, steps[i].error, steps[i].name);
      end else begin
        u_ports.expect_read(steps[i].addr, steps[i].data, steps[i].error, steps[i].name);
      end
    end
  endtask

  task automatic test_registers();
    int checked;
    int unmapped [$];
    int read_only[$];
    watchdog_limit = 200_000;

    // Reset values
    step_read(REG_ID, ID_VALUE, 1'b0, "ID");
    step_read(REG_BUILD, BUILD_VALUE, 1'b0, "BUILD");
    step_read(REG_CONTROL, 1, 1'b0, "CONTROL");
    step_read(REG_FREE_CELLS, NUM_CELLS, 1'b0, "FREE_CELLS");
    step_read(REG_FREE_ENTRIES, NUM_CELLS, 1'b0, "FREE_ENTRIES");
    step_read(REG_HELD_CELLS, NUM_PORTS * PROTECTED_RESERVE, 1'b0, "HELD_CELLS");
    step_read(REG_HELD_ENTRIES, NUM_PORTS * PROTECTED_RESERVE, 1'b0, "HELD_ENTRIES");
    step_read(REG_MAX_QUEUE, 0, 1'b0, "MAX_QUEUE");
    for (int c = 0; c < NUM_CLASSES; c++) begin
      step_read(REG_CLASS_LIMIT + 4 * c, NUM_CELLS, 1'b0, $sformatf("CLASS_LIMIT[%0d]", c));
      step_read(REG_QUANTUM + 4 * c, 2048, 1'b0, $sformatf("QUANTUM[%0d]", c));
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      step_read(REG_RESERVE + 4 * q, reset_reserve(q), 1'b0, $sformatf("RESERVE[%0d]", q));
      step_read(REG_DROP_COUNT + 4 * q, 0, 1'b0, $sformatf("DROP_COUNT[%0d]", q));
      step_read(REG_PUSHOUT_COUNT + 4 * q, 0, 1'b0, $sformatf("PUSHOUT_COUNT[%0d]", q));
      step_read(REG_WATERMARK + 4 * q, 0, 1'b0, $sformatf("WATERMARK[%0d]", q));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int offset = 0; offset <= REG_ERROR_KEEP; offset += 4) begin
        step_read(port_register(p, offset), 0, 1'b0, $sformatf("port %0d offset %0h", p, offset));
      end
    end

    // Unmapped addresses
    unmapped = '{
        'h000C,
        'h0024,
        'h003C,
        REG_CLASS_LIMIT + 4 * NUM_CLASSES,
        'h007C,
        REG_QUANTUM + 4 * NUM_CLASSES,
        'h0100,
        'h03FC,
        REG_RESERVE + 4 * NUM_QUEUES,
        REG_DROP_COUNT + 4 * NUM_QUEUES,
        REG_PUSHOUT_COUNT + 4 * NUM_QUEUES,
        REG_WATERMARK + 4 * NUM_QUEUES,
        'h1FFC,
        'h2014,
        'h2018,
        'h201C,
        port_register(NUM_PORTS, 0),
        'h3000,
        'hFFFC
    };
    foreach (unmapped[i]) begin
      step_read(unmapped[i], 0, 1'b1, $sformatf("unmapped %04h", unmapped[i]));
      step_write(unmapped[i], 32'hFFFF_FFFF, 1'b1, $sformatf("unmapped %04h", unmapped[i]));
    end

    // Writes to read-only registers change nothing
    read_only = '{
        REG_ID,
        REG_BUILD,
        REG_FREE_CELLS,
        REG_FREE_ENTRIES,
        REG_HELD_CELLS,
        REG_HELD_ENTRIES,
        REG_MAX_QUEUE
    };
    foreach (read_only[i]) begin
      step_write(read_only[i], 32'h0000_0000, 1'b1, $sformatf("read-only %04h", read_only[i]));
    end
    step_read(REG_ID, ID_VALUE, 1'b0, "ID after a write");
    step_read(REG_BUILD, BUILD_VALUE, 1'b0, "BUILD after a write");
    step_read(REG_FREE_CELLS, NUM_CELLS, 1'b0, "FREE_CELLS after a write");
    step_read(REG_HELD_CELLS, NUM_PORTS * PROTECTED_RESERVE, 1'b0, "HELD_CELLS after a write");

    // Fields and unused bits
    step_write(REG_CONTROL, 32'hFFFF_FFFE, 1'b0, "CONTROL");
    step_read(REG_CONTROL, 0, 1'b0, "CONTROL after writing FFFFFFFE");
    step_write(REG_CONTROL, 32'hFFFF_FFFF, 1'b0, "CONTROL");
    step_read(REG_CONTROL, 1, 1'b0, "CONTROL after writing FFFFFFFF");
    step_write(REG_CLASS_LIMIT, 32'hFFFF_FFFF, 1'b0, "CLASS_LIMIT[0]");
    step_read(REG_CLASS_LIMIT, COUNT_MASK, 1'b0, "CLASS_LIMIT[0] after writing FFFFFFFF");
    step_write(REG_CLASS_LIMIT, NUM_CELLS, 1'b0, "CLASS_LIMIT[0]");
    step_write(REG_QUANTUM, 100, 1'b0, "QUANTUM[0]");
    step_read(REG_QUANTUM, 2048, 1'b0, "QUANTUM[0] after writing 100");
    step_write(REG_QUANTUM, 2047, 1'b0, "QUANTUM[0]");
    step_read(REG_QUANTUM, 2048, 1'b0, "QUANTUM[0] after writing 2047");
    step_write(REG_QUANTUM, 2049, 1'b0, "QUANTUM[0]");
    step_read(REG_QUANTUM, 2049, 1'b0, "QUANTUM[0] after writing 2049");
    step_write(REG_QUANTUM, 32'hFFFF_FFFF, 1'b0, "QUANTUM[0]");
    step_read(REG_QUANTUM, 32'hFFFF, 1'b0, "QUANTUM[0] after writing FFFFFFFF");
    step_write(REG_QUANTUM, 2048, 1'b0, "QUANTUM[0]");

    // Reserves show in HELD_CELLS and HELD_ENTRIES
    step_write(REG_RESERVE, 32'hFFFF_E00A, 1'b0, "RESERVE[0]");
    step_read(REG_RESERVE, 10, 1'b0, "RESERVE[0] after writing FFFFE00A");
    step_read(REG_HELD_CELLS, NUM_PORTS * PROTECTED_RESERVE + 10, 1'b0,
              "HELD_CELLS after RESERVE[0] became 10");
    step_read(REG_HELD_ENTRIES, NUM_PORTS * PROTECTED_RESERVE + 10, 1'b0,
              "HELD_ENTRIES after RESERVE[0] became 10");
    step_write(REG_RESERVE, 0, 1'b0, "RESERVE[0]");
    step_read(REG_RESERVE + 4 * (NUM_QUEUES - 1), PROTECTED_RESERVE, 1'b0, "the last RESERVE");

    // Address bits 1:0 are ignored
    step_read(REG_ID + 3, ID_VALUE, 1'b0, "ID at offset 3");
    step_write(REG_CONTROL + 2, 0, 1'b0, "CONTROL at offset 2");
    step_read(REG_CONTROL + 1, 0, 1'b0, "CONTROL at offset 1");
    step_write(REG_CONTROL, 1, 1'b0, "CONTROL");

    // Statistics clear on write
    step_write(REG_DROP_COUNT, 32'h1234, 1'b0, "DROP_COUNT[0]");
    step_read(REG_DROP_COUNT, 0, 1'b0, "DROP_COUNT[0] after a write");
    step_write(REG_WATERMARK, 32'h1234, 1'b0, "WATERMARK[0]");
    step_read(REG_WATERMARK, 0, 1'b0, "WATERMARK[0] after a write");
    step_write(port_register(NUM_PORTS - 1, REG_ERROR_KEEP), 5, 1'b0, "the last ERROR_KEEP");
    step_read(port_register(NUM_PORTS - 1, REG_ERROR_KEEP), 0, 1'b0, "the last ERROR_KEEP");

    run_steps();

    // Back-to-back transfers, with psel held high from one access phase into the next setup
    checked = steps.size();
    u_ports.u_apb.back_to_back = 1'b1;
    steps.delete();
    step_read(REG_ID, ID_VALUE, 1'b0, "ID, back to back");
    step_read(REG_BUILD, BUILD_VALUE, 1'b0, "BUILD, back to back");
    step_write(REG_CONTROL, 0, 1'b0, "CONTROL, back to back");
    step_read(REG_CONTROL, 0, 1'b0, "CONTROL, back to back");
    step_read('h000C, 0, 1'b1, "unmapped 000C, back to back");
    step_write(REG_CONTROL, 1, 1'b0, "CONTROL, back to back");

    // A read samples in its setup cycle. Right behind a RESERVE write that is the first cycle after
    // it, which still shows the old held count. The next read samples in the fourth cycle, after
    // the third cycle from which HELD_CELLS shows the new reserve.
    step_write(REG_RESERVE + 4, 5, 1'b0, "RESERVE[1], back to back");
    step_read(REG_HELD_CELLS, NUM_PORTS * PROTECTED_RESERVE, 1'b0,
              "HELD_CELLS in the first cycle after RESERVE[1] became 5");
    // Queue 1 is a protected-class queue in the two-class build, so its reset reserve is replaced
    step_read(REG_HELD_CELLS,
              NUM_PORTS * PROTECTED_RESERVE + 5 - ((NUM_CLASSES == 2) ? PROTECTED_RESERVE : 0), 1'b0,
              "HELD_CELLS in the fourth cycle after RESERVE[1] became 5");
    step_write(REG_RESERVE + 4, 0, 1'b0, "RESERVE[1], back to back");
    run_steps();
    u_ports.u_apb.back_to_back = 1'b0;
    u_ports.u_apb.end_burst();
    figure("APB transfers checked", $sformatf(
           "%0d, with %0d unmapped addresses, then %0d back to back",
           checked,
           unmapped.size(),
           steps.size()
           ));
    pass();
  endtask

  // SMALL BUILD
  task automatic test_small_random(input int cycles);
    longint start;
    watchdog_limit = longint'(cycles) + 100_000;
    foreach (setup.sink_mode[p]) setup.backpressure_percent[p] = (p % 2 == 1) ? 20 : 0;
    traffic.dest_mode = DEST_RANDOM_UNICAST;
    traffic.max_length = 512;
    traffic.load_percent = 60;
    start = cycle;
    start_traffic();
    repeat (cycles) @(posedge clk);
    stop_and_drain();
    check_statistics();
    check_model(1'b0);
    figure("copies dropped", $sformatf(
           "%0d of %0d",
           scoreboard.missing_total(),
           longint'(scoreboard.missing_total()) + scoreboard.frames_out
           ));
    figure("model admission decisions", $sformatf(
           "%0d first cells, %0d of them within the timing margin, %0d later cells within it",
           model.decisions,
           model.uncertain_first,
           model.uncertain_decisions - model.uncertain_first
           ));
    report_traffic(cycle - start);
    pass();
  endtask

  // FULL BUFFER WITH READS
  task automatic test_full_buffer_reads(input int cycles);
    longint start;
    watchdog_limit = longint'(cycles) + 100_000;

    // Queue 0 may take the whole buffer, so pushout never starts and free falls to zero.
    u_ports.expect_write(REG_RESERVE, NUM_CELLS, 1'b0, "RESERVE[0]");

    // Every source sends short frames to queue 0
    foreach (traffic.permutation[p]) traffic.permutation[p] = 0;
    traffic.dest_mode = DEST_PERMUTATION;
    traffic.lowest_class = 0;
    traffic.highest_class = 0;
    traffic.min_length = 64;
    traffic.max_length = 256;
    setup.sink_mode[0] = SINK_PLAIN;
    setup.plain_ready_percent = 50;

    start = cycle;
    start_traffic();
    repeat (cycles) @(posedge clk);
    stop_and_drain();
    check_statistics();
    check_model(1'b0);
    if (scoreboard.missing_total() == 0) fail("no copy was dropped, so the buffer never filled");
    figure("copies dropped at full", $sformatf(
           "%0d of %0d",
           scoreboard.missing_total(),
           longint'(scoreboard.missing_total()) + scoreboard.frames_out
           ));
    report_traffic(cycle - start);
    pass();
  endtask

  // EVERY PORT TURNS OVER IN ONE CYCLE
  localparam longint LATENCY_BOUND = 64;  // ready cycles from E to the protected first beat
  localparam longint APPEND_BOUND = 3 * NUM_PORTS + 5;  // cycles from T to the append
  localparam longint TURNOVER_GAP = 43;
  localparam longint READY_HISTORY = 16384;
  localparam int ROUND_LIMIT = 20_000;

  typedef enum int {
    SINKS_EIGHT_BEAT,
    SINKS_DEEP,
    SINKS_MIXED
  } turnover_sinks_e;

  typedef enum int {
    PROTECTED_QUEUED,
    PROTECTED_BEFORE_TLAST,
    PROTECTED_AFTER_TLAST
  } protected_timing_e;

  bit turnover_watch;
  bit turnover_shown[NUM_PORTS];
  int turnover_beats[NUM_PORTS];  // beats taken of the frame on the port
  longint turnover_first[NUM_PORTS][$];
  longint turnover_last[NUM_PORTS][$];
  longint turnover_keys[NUM_PORTS][$];
  longint ready_count[NUM_PORTS];
  longint ready_history[NUM_PORTS][int'(READY_HISTORY)];

  initial begin
    turnover_watch = 1'b0;
    foreach (ready_count[p]) ready_count[p] = 0;
  end

  // Ready cycles count towards the latency bound only with pause low and tready high
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS && turnover_watch; p++) begin
      if (!egress_pause[p] && m_axis_tready[p]) ready_count[p]++;
      ready_history[p][int'(cycle%READY_HISTORY)] = ready_count[p];
      if (m_axis_tvalid[p] && !turnover_shown[p]) begin
        turnover_shown[p] = 1'b1;
        turnover_beats[p] = 0;
        turnover_first[p].push_back(cycle);
        turnover_keys[p].push_back(frame_key(int'(m_axis_tdata[p][7:0]),
                                             int'(m_axis_tdata[p][63:32])));
      end
      if (m_axis_tvalid[p] && m_axis_tready[p]) begin
        turnover_beats[p]++;
        if (m_axis_tlast[p]) begin
          turnover_shown[p] = 1'b0;
          turnover_last[p].push_back(cycle);
        end
      end
    end
  end

  // Sink changes land between edges, so every port sees them in the same cycle
  task automatic hold_sinks();
    @(posedge clk);
    #1;
    foreach (setup.sink_mode[p]) setup.sink_mode[p] = SINK_PLAIN;
    setup.plain_ready_percent = 0;
  endtask

  task automatic open_sinks(logic [NUM_PORTS-1:0] deep);
    @(posedge clk);
    #1;
    foreach (setup.sink_mode[p]) setup.sink_mode[p] = deep[p] ? SINK_MAC_DEEP : SINK_MAC;
  endtask

  task automatic wait_turnover(string what, ref int waited);
    @(posedge clk);
    if (++waited > ROUND_LIMIT) fail($sformatf("testbench: %s not reached", what));
  endtask

  function automatic void send_protected(mlw_frame frames[NUM_PORTS]);
    foreach (frames[p]) if (frames[p] != null) traffic.add_directed(frames[p]);
  endfunction

  function automatic bit protected_sent(mlw_frame frames[NUM_PORTS]);
    foreach (frames[p]) if (frames[p] != null && frames[p].delivered == 0) return 1'b0;
    return 1'b1;
  endfunction

  // PROTECTED-CLASS LATENCY
  mlw_statistic protected_ready;
  int latency_violations;
  int priority_violations;
  longint latency_worst;
  string latency_worst_text;

  function automatic void check_protected(int round, int port, mlw_frame f, bit queued_before,
                                          longint turnover, string timing);
    int position = -1;
    longint t = f.last_cycle;
    longint e;
    longint starts[$];
    longint ends[$];
    longint ready;
    foreach (turnover_keys[port][i]) if (turnover_keys[port][i] == f.key) position = i;
    if (position < 0) fail($sformatf("testbench: round %0d, %s not seen", round, frame_name(f)));
    if (queued_before && position != 1) begin
      priority_violations++;
      $display("round %0d, port %0d: another frame started ahead of the protected %s", round, port,
               frame_name(f));
    end
    for (int i = 0; i < position; i++) begin
      starts.push_back(turnover_first[port][i]);
      ends.push_back(turnover_last[port][i]);
    end
    e = protected_window_end(t, APPEND_BOUND, TURNOVER_GAP, starts, ends);
    if (turnover_first[port][position] - e >= READY_HISTORY)
      fail($sformatf("testbench: round %0d, %s too late to measure", round, frame_name(f)));
    ready = ready_history[port][int'(turnover_first[port][position] % READY_HISTORY)]
        - ready_history[port][int'(e % READY_HISTORY)];
    protected_ready.add(ready);
    if (ready > LATENCY_BOUND) latency_violations++;
    if (ready > latency_worst) begin
      latency_worst = ready;
      latency_worst_text = $sformatf(
          "round %0d, port %0d, %s: tlast in at cycle %0d (%0d from the turnover), E %0d, first beat %0d, %0d ready cycles",
          round,
          port,
          timing,
          t,
          t - turnover,
          e,
          turnover_first[port][position],
          ready
      );
    end
    $display("round %0d: protected on port %0d %s, T %0d, E %0d, first beat %0d, %0d ready cycles",
             round, port, timing, t, e, turnover_first[port][position], ready);
  endfunction

  task automatic test_turnover_all();
    int rounds = 3 * NUM_PORTS;
    int protected_count = 1;
    bit protected_paced = $test$plusargs("PROTECTED_PACED");
    mlw_statistic slowest[3];
    mlw_statistic eight_beat_gaps = new();
    mlw_statistic deep_gaps = new();
    mlw_statistic later_gaps = new();
    int gap_violations = 0;
    longint gap_worst = 0;
    longint deep_worst = 0;
    string gap_worst_text = "none";
    string deep_worst_text = "none";
    longint start;
    void'($value$plusargs("ROUNDS=%d", rounds));
    void'($value$plusargs("PROTECTED_PORTS=%d", protected_count));
    if (protected_count < 1 || protected_count > NUM_PORTS) protected_count = NUM_PORTS;
    foreach (slowest[i]) slowest[i] = new();
    protected_ready = new();
    latency_violations = 0;
    priority_violations = 0;
    latency_worst = -1;
    latency_worst_text = "none";
    watchdog_limit = longint'(rounds) * ROUND_LIMIT + 200_000;
    traffic.paced = 1'b0;
    traffic_enable <= 1'b1;
    start = cycle;

    for (int round = 0; round < rounds; round++) begin
      int first_port = round % NUM_PORTS;
      turnover_sinks_e sinks = turnover_sinks_e'((round / NUM_PORTS) % 3);
      logic [NUM_PORTS-1:0] deep = '0;
      int lead_length;
      int shift = 1 + round % (NUM_PORTS - 1);
      protected_timing_e timing = protected_timing_e'(rng.range(0, 2));
      int protected_length = rng.range(64, 512);
      int beats_left = (beat_count(protected_length) + rng.range(-24, 16)) / 4;
      int delay = rng.range(0, 40);
      int queued[NUM_PORTS];
      int waited = 0;
      longint common_last;
      longint round_slowest = 0;
      mlw_frame protected_frames[NUM_PORTS];

      // A one-cell lead is held whole before tready rises, so every sink takes its tlast together.
      // Longer leads end together only where every sink drains at the same pace.
      if (sinks == SINKS_EIGHT_BEAT) lead_length = rng.range(64, FRAME_MAX_BYTES);
      else lead_length = rng.range(57, 64);
      if (sinks == SINKS_DEEP) deep = '1;
      if (sinks == SINKS_MIXED) foreach (deep[p]) deep[p] = rng.chance(50);

      foreach (turnover_first[p]) begin
        turnover_first[p].delete();
        turnover_last[p].delete();
        turnover_keys[p].delete();
        turnover_shown[p]   = 1'b0;
        protected_frames[p] = null;
      end
      turnover_watch = 1'b1;
      hold_sinks();

      // One lead frame of the same length per port, then 3 to 32-cell frames queued behind it
      for (int p = 0; p < NUM_PORTS; p++) begin
        int source = (p + shift) % NUM_PORTS;
        queued[p] = rng.range(1, 3);
        traffic.add_directed(traffic.make_frame(source, lead_length, rng.range(0, NUM_CLASSES - 2),
                                                1 << p));
        for (int i = 0; i < queued[p]; i++) begin
          traffic.add_directed(traffic.make_frame(source, rng.range(129, FRAME_MAX_BYTES),
                                                  rng.range(0, NUM_CLASSES - 2), 1 << p));
        end
      end
      while (m_axis_tvalid != '1) wait_turnover("a lead frame on every port", waited);

      // Protected frames, spread over the ports, each from the source across from its port
      for (int k = 0; k < protected_count; k++) begin
        int p = (first_port + k * NUM_PORTS / protected_count) % NUM_PORTS;
        protected_frames[p] = traffic.make_frame((p + NUM_PORTS / 2) % NUM_PORTS,
                                                 protected_length, NUM_CLASSES - 1, 1 << p);
      end
      if (timing == PROTECTED_QUEUED) send_protected(protected_frames);
      while (ingress_idle != '1) wait_turnover("the end of ingress", waited);
      repeat (scoreboard.order_margin + 20) @(posedge clk);

      // Every lead starts in one cycle
      open_sinks(deep);

      // A lead beat takes about four cycles, as does a paced ingress beat, so this puts the
      // protected tlast near the turnover.
      if (protected_paced) begin
        traffic.paced = 1'b1;
        beats_left = beat_count(protected_length) + 1 + rng.range(-6, 4);
      end
      if (timing == PROTECTED_BEFORE_TLAST) begin
        while (turnover_beats[first_port] + beats_left < beat_count(lead_length) &&
               turnover_last[first_port].size() == 0) begin
          wait_turnover("the protected frame's start", waited);
        end
        send_protected(protected_frames);
      end
      if (timing == PROTECTED_AFTER_TLAST) begin
        while (turnover_last[first_port].size() == 0) wait_turnover("the turnover", waited);
        repeat (delay) @(posedge clk);
        send_protected(protected_frames);
      end
      while (scoreboard.outstanding != 0 || !protected_sent(protected_frames)) begin
        wait_turnover("the end of the round", waited);
      end

      // A deep sink may still hold most of a maximum frame, and it must be empty for the next round
      repeat ((deep != '0) ? 1300 : 150) @(posedge clk);
      turnover_watch = 1'b0;
      traffic.paced = 1'b0;

      // Leads end in one cycle
      common_last = turnover_last[0][0];
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (turnover_last[p][0] != common_last) begin
          fail($sformatf(
               "testbench: round %0d, port %0d took its lead tlast in cycle %0d and port 0 in %0d",
               round,
               p,
               turnover_last[p][0],
               common_last
               ));
        end
      end

      // Gaps at the turnover and behind it, wherever a frame that came in before it was queued.
      // Only an eight-beat sink needs the first beat within 43 cycles to keep line rate.
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit late = protected_frames[p] != null && timing != PROTECTED_QUEUED;
        int left = queued[p] + ((protected_frames[p] != null && !late) ? 1 : 0);
        for (int i = 1; i < turnover_first[p].size() && left > 0; i++) begin
          longint gap = turnover_first[p][i] - turnover_last[p][i-1];
          string text = $sformatf(
              "round %0d, port %0d, %0d cycles from tlast in cycle %0d to the first beat of frame %0d:%0d",
              round,
              p,
              gap,
              turnover_last[p][i-1],
              turnover_keys[p][i] >> 32,
              turnover_keys[p][i] & 64'hFFFF_FFFF
          );
          if (i == 1 && gap > round_slowest) round_slowest = gap;
          if (deep[p]) begin
            if (i == 1) deep_gaps.add(gap);
            if (gap > deep_worst) begin
              deep_worst = gap;
              deep_worst_text = text;
            end
          end else begin
            if (i == 1) eight_beat_gaps.add(gap);
            else later_gaps.add(gap);
            if (gap > longint'(EGRESS_GAP_LIMIT)) gap_violations++;
            if (gap > gap_worst) begin
              gap_worst = gap;
              gap_worst_text = text;
            end
          end
          if (!late || turnover_keys[p][i] != protected_frames[p].key) left--;
        end
      end
      slowest[sinks].add(round_slowest);
      $display("round %0d: %s, lead %0d bytes, turnover in cycle %0d, slowest port %0d cycles",
               round, sinks.name(), lead_length, common_last, round_slowest);

      foreach (protected_frames[p]) begin
        if (protected_frames[p] != null) begin
          check_protected(round, p, protected_frames[p], timing == PROTECTED_QUEUED, common_last,
                          timing.name());
        end
      end
      hold_sinks();
    end

    // Figures first, so a failing run still shows them
    figure("turnover tlast to next first beat, slowest port, eight-beat sinks",
           slowest[SINKS_EIGHT_BEAT].text());
    figure("turnover tlast to next first beat, slowest port, deep sinks",
           slowest[SINKS_DEEP].text());
    figure("turnover tlast to next first beat, slowest port, mixed sinks",
           slowest[SINKS_MIXED].text());
    figure("turnover tlast to next first beat, every eight-beat port", eight_beat_gaps.text());
    figure("turnover tlast to next first beat, every deep port", deep_gaps.text());
    figure("tlast to next first beat behind the turnover, eight-beat ports", later_gaps.text());
    figure("gaps above 43 cycles at eight-beat ports", $sformatf(
           "%0d, longest %s", gap_violations, gap_worst_text));
    figure("longest gap at a deep port", deep_worst_text);
    figure("protected-class ready cycles from E to first beat", protected_ready.text());
    figure("protected-class longest", latency_worst_text);

    open_sinks('0);
    stop_and_drain();
    check_statistics();
    check_no_loss();
    check_model(1'b1);
    report_traffic(cycle - start);
    if (latency_violations != 0) begin
      fail($sformatf(
           "%0d of %0d protected-class frames over the %0d-cycle bound, longest %s",
           latency_violations,
           protected_ready.count,
           LATENCY_BOUND,
           latency_worst_text
           ));
    end
    if (priority_violations != 0) begin
      fail($sformatf(
           "%0d protected-class frames queued before the turnover were not the port's next frame",
           priority_violations
           ));
    end
    if (gap_violations != 0) begin
      fail($sformatf(
           "%0d gaps from tlast to the next first beat above %0d cycles at eight-beat sinks with the next frame queued, longest %s",
           gap_violations,
           EGRESS_GAP_LIMIT,
           gap_worst_text
           ));
    end
    pass();
  endtask

  // WRITE SLOT RATE
  // Every port sends one-beat frames back to back while every output is paused, so no cell is
  // read and no bank is taken from the writer. Each cell the slot decides frees a staging cell,
  // so the tlast beats taken at the ports count the slot's cells one for one.
  localparam int SLOT_FRAME_BYTES = 8;
  localparam int SLOT_BLOCK = 64;  // cycles per block of the per-block minimum

  task automatic test_slot_rate(input int frames_per_port);
    longint window_start;
    longint window_end;
    longint cells_start;
    longint block_start;
    longint cells_block;
    longint taken;
    longint cycles;
    int block_least = SLOT_BLOCK;
    int blocks = 0;
    int value;
    bit error;
    bit dry = 1'b0;
    watchdog_limit = longint'(frames_per_port) * NUM_PORTS * 2 + 100_000;
    traffic.paced = 1'b0;
    pause_directed <= '1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < frames_per_port; i++) begin
        traffic.add_directed(traffic.make_frame(p, SLOT_FRAME_BYTES, rng.range(0, NUM_CLASSES - 2),
                                                1 << ((p + 1 + i) % NUM_PORTS)));
      end
    end
    traffic_enable <= 1'b1;

    // Measure once every staging cell has filled, and stop when the first source runs dry
    while (scoreboard.cells_in == 0) @(posedge clk);
    repeat (4 * NUM_PORTS) @(posedge clk);
    window_start = cycle;
    cells_start = scoreboard.cells_in;
    block_start = cycle;
    cells_block = cells_start;
    while (!dry) begin
      @(posedge clk);
      foreach (traffic.directed[p]) if (traffic.directed[p].items.size() == 0) dry = 1'b1;
      if (cycle - block_start == longint'(SLOT_BLOCK)) begin
        if (scoreboard.cells_in - cells_block < longint'(block_least))
          block_least = int'(scoreboard.cells_in - cells_block);
        blocks++;
        block_start = cycle;
        cells_block = scoreboard.cells_in;
      end
    end
    window_end = cycle;
    taken = scoreboard.cells_in - cells_start;
    cycles = window_end - window_start;

    // Cells are still arriving here, so this read is not one for the model
    u_ports.apb_read(REG_FREE_CELLS, value, error);

    pause_directed <= '0;
    stop_and_drain();
    figure("cells taken per cycle with one-beat frames on every port", $sformatf(
           "%.3f (%0d cells in %0d cycles), fewest in a %0d-cycle block %0d of %0d blocks",
           real'(taken) / real'(cycles), taken, cycles, SLOT_BLOCK, block_least, blocks));
    figure("FREE_CELLS at the end of the window", $sformatf("%0d", value));
    check_statistics();
    check_no_loss();
    check_model(1'b1);
    if (blocks == 0) fail("testbench: the window held no whole block");

    // One cell per cycle, less one cycle at each end of the window for sampling
    if (taken < cycles - 2) begin
      fail($sformatf(
           "write slot took %0d cells in %0d cycles with every port ready", taken, cycles));
    end
    pass();
  endtask

  // EGRESS READ SLOT WORST CASE
  // Even ports send maximum frames, started together so that their refills fall due together.
  // Odd ports turn over together from one-cell leads, with 129 to 1,024-byte frames queued behind,
  // so their start reads pile up and pass the 12-cycle level. The odd release is swept over one
  // cell time of the even ports, because the phase of the even refills is not seen at the ports.
  localparam int WORST_ROUNDS = 36;
  localparam int WORST_CELL_CYCLES = 33;  // a 64-byte cell takes 32.8 cycles at 1 Gb/s

  task automatic open_ports(logic [NUM_PORTS-1:0] ports);
    @(posedge clk);
    #1;
    foreach (ports[p]) if (ports[p]) setup.sink_mode[p] = SINK_MAC;
  endtask

  task automatic test_egress_worst_case();
    logic [NUM_PORTS-1:0] even_ports;
    mlw_statistic odd_gaps = new();
    mlw_statistic other_gaps = new();
    int gap_violations = 0;
    longint gap_worst = 0;
    string gap_worst_text = "none";
    int free_least = NUM_CELLS;
    int free_most = 0;
    longint start;
    foreach (even_ports[p]) even_ports[p] = (p % 2) == 0;
    watchdog_limit = longint'(WORST_ROUNDS) * ROUND_LIMIT + 200_000;
    traffic.paced = 1'b0;
    traffic_enable <= 1'b1;
    start = cycle;

    for (int round = 0; round < WORST_ROUNDS; round++) begin
      int offset = round % (WORST_CELL_CYCLES + 1);
      int queued[NUM_PORTS];
      int waited = 0;
      int value;
      bit error;
      longint common_last;

      foreach (turnover_first[p]) begin
        turnover_first[p].delete();
        turnover_last[p].delete();
        turnover_keys[p].delete();
        turnover_shown[p] = 1'b0;
      end
      turnover_watch = 1'b1;
      hold_sinks();

      // Frames of each port come from one source, so they leave in the order queued
      for (int p = 0; p < NUM_PORTS; p++) begin
        int source = (p + 1 + round) % NUM_PORTS;
        if (even_ports[p]) begin
          queued[p] = 2;
          for (int i = 0; i < queued[p]; i++) begin
            traffic.add_directed(traffic.make_frame(source, FRAME_MAX_BYTES,
                                                    rng.range(0, NUM_CLASSES - 2), 1 << p));
          end
        end else begin
          queued[p] = rng.range(2, 3);
          traffic.add_directed(traffic.make_frame(source, rng.range(57, 64),
                                                  rng.range(0, NUM_CLASSES - 2), 1 << p));
          for (int i = 0; i < queued[p]; i++) begin
            traffic.add_directed(traffic.make_frame(source, rng.range(129, 1024),
                                                    rng.range(0, NUM_CLASSES - 2), 1 << p));
          end
        end
      end
      while (m_axis_tvalid != '1) wait_turnover("a first frame on every port", waited);
      while (ingress_idle != '1) wait_turnover("the end of ingress", waited);
      repeat (scoreboard.order_margin + 20) @(posedge clk);

      // Ports may already have read a held lead whole, so this read is not one for the model
      u_ports.apb_read(REG_FREE_CELLS, value, error);
      if (value < free_least) free_least = value;
      if (value > free_most) free_most = value;

      // Even ports start in one cycle, odd leads are released two cells and the offset later
      open_ports(even_ports);
      repeat (2 * WORST_CELL_CYCLES + offset) @(posedge clk);
      open_ports(~even_ports);
      while (scoreboard.outstanding != 0) wait_turnover("the end of the round", waited);
      repeat (150) @(posedge clk);
      turnover_watch = 1'b0;

      common_last = turnover_last[1][0];
      for (int p = 1; p < NUM_PORTS; p += 2) begin
        if (turnover_last[p][0] != common_last) begin
          fail($sformatf(
               "testbench: round %0d, port %0d took its lead tlast in cycle %0d and port 1 in %0d",
               round,
               p,
               turnover_last[p][0],
               common_last
               ));
        end
      end

      // Every frame after the first was queued at its predecessor's tlast
      for (int p = 0; p < NUM_PORTS; p++) begin
        int frames = queued[p] + (even_ports[p] ? 0 : 1);
        if (turnover_first[p].size() != frames || turnover_last[p].size() != frames) begin
          fail($sformatf(
               "testbench: round %0d, port %0d showed %0d first beats and %0d tlasts of %0d frames",
               round,
               p,
               turnover_first[p].size(),
               turnover_last[p].size(),
               frames
               ));
        end
        for (int i = 1; i < frames; i++) begin
          longint gap = turnover_first[p][i] - turnover_last[p][i-1];
          if (!even_ports[p] && i == 1) odd_gaps.add(gap);
          else other_gaps.add(gap);
          if (gap > longint'(EGRESS_GAP_LIMIT)) gap_violations++;
          if (gap > gap_worst) begin
            gap_worst = gap;
            gap_worst_text = $sformatf(
                "round %0d, port %0d, %0d cycles from tlast in cycle %0d", round, p, gap,
                turnover_last[p][i-1]);
          end
        end
      end
      $display("round %0d: odd release %0d cycles after the even start, odd turnover in cycle %0d",
               round, 2 * WORST_CELL_CYCLES + offset, common_last);
      hold_sinks();
    end

    // An underrun at an eight-beat sink fails in the egress MAC model as it happens
    figure("odd-port turnover, tlast to next first beat", odd_gaps.text());
    figure("other gaps with the next frame queued", other_gaps.text());
    figure("gaps above 43 cycles", $sformatf("%0d, longest %s", gap_violations, gap_worst_text));
    figure("FREE_CELLS before each round", $sformatf("%0d to %0d", free_least, free_most));
    open_sinks('0);
    stop_and_drain();
    check_statistics();
    check_no_loss();
    check_model(1'b1);
    report_traffic(cycle - start);
    if (gap_violations != 0) begin
      fail($sformatf("%0d gaps above %0d cycles, longest %s", gap_violations, EGRESS_GAP_LIMIT,
                     gap_worst_text));
    end
    pass();
  endtask

  // TEST SELECTION
  initial begin
    int cycles;
    string list_name;
    rst_n = 1'b1;
    traffic_enable = 1'b0;
    pause_directed = '0;
    watchdog_limit = 1_000_000;
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "none";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 0;
    // A seed or an option kept as a list line of its own runs under its own name
    if (!$value$plusargs("NAME=%s", list_name)) list_name = test;
    test_name = {BUILD_NAME, "_", list_name};
    rng = new(longint'(seed) + 5);
    setup = new(NUM_PORTS);
    scoreboard = new(NUM_PORTS, NUM_CLASSES);
    traffic = new(NUM_PORTS, NUM_CLASSES, seed, scoreboard);
    model = new(NUM_PORTS, NUM_CLASSES, NUM_CELLS, EXACT_VICTIM ? VICTIM_EXACT : VICTIM_QUASI);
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
      "uc1_line_rate": test_line_rate((cycles != 0) ? cycles : 300_000, SINK_MAC);
      "cut_through": test_line_rate((cycles != 0) ? cycles : 60_000, SINK_MAC_DEEP);
      "backpressure_pause": test_backpressure_pause((cycles != 0) ? cycles : 60_000);
      "ingress_errors": test_ingress_errors();
      "tail_drop": test_tail_drop((cycles != 0) ? cycles : 400_000 / int'(NUM_PORTS));
      "reset_traffic": test_reset_traffic((cycles != 0) ? cycles : 8_000);
      "apb_registers": test_registers();
      "random": test_small_random((cycles != 0) ? cycles : 30_000);
      "full_buffer_reads": test_full_buffer_reads((cycles != 0) ? cycles : 30_000);
      "turnover_all": test_turnover_all();
      "slot_rate": test_slot_rate(NUM_CELLS / (2 * NUM_PORTS));
      "egress_worst_case": test_egress_worst_case();
      default: fail($sformatf("no test named %s", test));
    endcase
  end

endmodule
