module mlw_pushout_harness
  import mlw_tb_pkg::*;
  import mlw_ref_model_pkg::*;
  import mlw_pushout_pkg::*;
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
  input logic pslverr,

  // INTERNAL NETS
  input logic pushout_valid,
  input logic pushout_done,
  input int pushout_queue,
  input int queue_length[NUM_PORTS*NUM_CLASSES],
  input int queue_frames[NUM_PORTS*NUM_CLASSES],
  input logic dequeue_request_valid,
  input int dequeue_request_queue,
  input logic pushout_request_valid,
  input int pushout_request_queue,
  input logic dequeue_valid,
  input logic dequeue_done,
  input int dequeue_queue
);

  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam realtime CLOCK_PERIOD = 15.625ns;  // 64 MHz
  localparam int PROTECTED_RESERVE = NUM_CELLS / (8 * NUM_PORTS);
  localparam int APPEND_BOUND = 3 * NUM_PORTS + 5;  // cycles from T to the append
  localparam int TURNOVER_GAP = 43;
  localparam int HEADROOM = (NUM_CELLS / 4 < 32) ? NUM_CELLS / 4 : 32;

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
  mlw_ref_model model;
  mlw_random rng;
  int seed;
  string test;
  string list_name;
  logic [NUM_PORTS-1:0] source_tvalid;
  logic [NUM_PORTS-1:0] source_tready;
  logic [NUM_PORTS-1:0] ingress_hold;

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
    .s_axis_tvalid(source_tvalid),
    .s_axis_tready(source_tready),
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

  // INGRESS HOLD
  // A held port shows tvalid low to the block and tready low to its MAC. The hold starts in the
  // cycle after the armed number of beats has moved, so tvalid never falls under a waiting beat.
  int hold_after[NUM_PORTS];
  int hold_taken[NUM_PORTS];
  bit hold_release[NUM_PORTS];

  assign s_axis_tvalid = source_tvalid & ~ingress_hold;
  assign source_tready = s_axis_tready & ~ingress_hold;

  initial begin
    ingress_hold = '0;
    foreach (hold_after[p]) begin
      hold_after[p] = 0;
      hold_taken[p] = 0;
      hold_release[p] = 1'b0;
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (hold_release[p]) begin
        ingress_hold[p] <= 1'b0;
        hold_release[p] = 1'b0;
      end
      if (hold_after[p] > 0 && source_tvalid[p] && source_tready[p]) begin
        hold_taken[p]++;
        if (hold_taken[p] == hold_after[p]) begin
          ingress_hold[p] <= 1'b1;
          hold_after[p] = 0;
        end
      end
    end
  end

  task automatic arm_hold(int port, int beats);
    hold_taken[port] = 0;
    hold_after[port] = beats;
  endtask

  // PAUSE AND WATCHDOG
  assign egress_pause = pause_directed;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) fail($sformatf("watchdog expired at cycle %0d", cycle));
  end

  // RESERVE SHADOW
  // For a few cycles after a RESERVE write a pushout may still be decided on the old value, so
  // the floor is the lower of the two until then.
  int reserve_now[NUM_QUEUES];
  int reserve_old[NUM_QUEUES];
  longint reserve_changed[NUM_QUEUES];

  function automatic int reserve_floor(int q);
    if (cycle <= reserve_changed[q] + 6)
      return (reserve_old[q] < reserve_now[q]) ? reserve_old[q] : reserve_now[q];
    return reserve_now[q];
  endfunction

  // PUSHOUT MONITOR
  int previous_length[NUM_QUEUES];
  int pushout_seen[NUM_QUEUES];
  longint pushout_last[NUM_QUEUES];
  int pushout_run[NUM_QUEUES];
  int pushout_longest_run[NUM_QUEUES];
  longint pushout_total;
  longint pushout_forbidden_from;
  longint pushout_forbidden_until;
  real ratio_sum;
  longint ratio_count;
  int reserve_slack_min;
  bit pushout_trace;

  initial begin
    pushout_total = 0;
    pushout_forbidden_from = -1;
    pushout_forbidden_until = -1;
    ratio_sum = 0.0;
    ratio_count = 0;
    reserve_slack_min = NUM_CELLS;
    pushout_trace = $test$plusargs("PUSHOUT_TRACE");
    foreach (pushout_seen[q]) begin
      pushout_seen[q] = 0;
      pushout_last[q] = -10;
      pushout_run[q] = 0;
      pushout_longest_run[q] = 0;
    end
  end

  // The model places the block's pushouts at the cycle of their response
  function automatic void log_pushout(int q);
    mlw_model_event e = new();
    e.kind  = EV_PUSHOUT;
    e.cycle = cycle;
    e.queue = q;
    scoreboard.events.push_back(e);
  endfunction

  always @(posedge clk) begin
    if (!in_reset && pushout_valid && pushout_done) begin
      int q;
      int longest;
      q = pushout_queue;
      longest = 0;
      if (q < 0 || q >= NUM_QUEUES) fail($sformatf("pushout of queue %0d at cycle %0d", q, cycle));
      if (q % NUM_CLASSES == NUM_CLASSES - 1) begin
        fail($sformatf("protected-class queue %0d was a pushout victim at cycle %0d", q, cycle));
      end
      if (queue_length[q] < reserve_floor(q)) begin
        fail($sformatf(
             "pushout left queue %0d at %0d cells, below its reserve of %0d, at cycle %0d",
             q,
             queue_length[q],
             reserve_floor(
                 q
             ),
             cycle
             ));
      end
      if (queue_length[q] - reserve_floor(q) < reserve_slack_min)
        reserve_slack_min = queue_length[q] - reserve_floor(q);
      if (pushout_forbidden_from >= 0 && cycle >= pushout_forbidden_from &&
          cycle <= pushout_forbidden_until) begin
        fail($sformatf(
             "pushout of queue %0d at cycle %0d, with pushout disabled from cycle %0d",
             q,
             cycle,
             pushout_forbidden_from
             ));
      end
      for (int other = 0; other < NUM_QUEUES; other++) begin
        if (other % NUM_CLASSES != NUM_CLASSES - 1 && previous_length[other] > longest)
          longest = previous_length[other];
      end
      ratio_sum += (longest > 0) ? real'(previous_length[q]) / real'(longest) : 1.0;
      if (pushout_trace) begin
        $display("pushout cycle %0d: queue %0d from %0d cells to %0d, longest queue %0d cells", cycle,
                 q, previous_length[q], queue_length[q], longest);
      end
      ratio_count++;
      pushout_seen[q]++;
      pushout_total++;
      log_pushout(q);
      pushout_run[q] = (pushout_last[q] == cycle - 1) ? pushout_run[q] + 1 : 1;
      if (pushout_run[q] > pushout_longest_run[q]) pushout_longest_run[q] = pushout_run[q];
      pushout_last[q] = cycle;
    end
    foreach (previous_length[q]) previous_length[q] = queue_length[q];
  end

  // STATUS TRACE
  // FREE_CELLS and HELD_CELLS are polled from +STATUS_TRACE_FROM for +STATUS_TRACE_CYCLES cycles
  // to trace a model finding. Use it only in tests that make no APB access under traffic.
  initial begin
    longint trace_from;
    longint trace_cycles;
    longint setup_cycle;
    int value;
    if ($value$plusargs("STATUS_TRACE_FROM=%d", trace_from)) begin
      if (!$value$plusargs("STATUS_TRACE_CYCLES=%d", trace_cycles)) trace_cycles = 400;
      while (cycle < trace_from) @(posedge clk);
      setup_cycle = cycle;
      u_ports.read_register(REG_HELD_CELLS, value);
      $display("status cycle %0d: HELD_CELLS %0d", setup_cycle, value & COUNT_MASK);
      while (cycle < trace_from + trace_cycles) begin
        setup_cycle = cycle;
        u_ports.read_register(REG_FREE_CELLS, value);
        $display("status cycle %0d: FREE_CELLS %0d", setup_cycle, value & COUNT_MASK);
      end
      setup_cycle = cycle;
      u_ports.read_register(REG_HELD_CELLS, value);
      $display("status cycle %0d: HELD_CELLS %0d", setup_cycle, value & COUNT_MASK);
    end
  end

  always @(posedge clk) begin
    if (pushout_trace && !in_reset && pushout_request_valid)
      $display("pushout request cycle %0d: queue %0d", cycle, pushout_request_queue);
  end

  // QUEUE STATE BOUNDS
  // A removal from an empty queue shows as a length or frame count that wraps past NUM_CELLS.
  always @(posedge clk) begin
    if (!in_reset) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (queue_length[q] < 0 || queue_length[q] > NUM_CELLS || queue_frames[q] < 0 ||
            queue_frames[q] > NUM_CELLS || queue_frames[q] > queue_length[q]) begin
          fail($sformatf(
               "queue %0d holds %0d cells in %0d frames at cycle %0d",
               q,
               queue_length[q],
               queue_frames[q],
               cycle
               ));
        end
      end
    end
  end

  // DEQUEUE AND PUSHOUT OF ONE QUEUE
  // Both requests are answered one cycle later. A dequeue whose queue lost its head to a pushout
  // in the last few cycles carries a stale head and may be cancelled, so the pushout may then be
  // done. Otherwise the dequeue must be done and the pushout cancelled.
  longint meet_count;
  longint meet_stale;
  longint meet_one_frame;
  longint meet_dequeue_done;
  bit meet_pending;
  bit meet_clean;
  int meet_queue;
  int meet_frames;
  longint meet_first;

  initial begin
    meet_count = 0;
    meet_stale = 0;
    meet_one_frame = 0;
    meet_dequeue_done = 0;
    meet_pending = 1'b0;
    meet_first = -1;
  end

  always @(posedge clk) begin
    if (in_reset) begin
      meet_pending = 1'b0;
    end else begin
      if (meet_pending) begin
        bit removed;
        bit sent;
        removed = pushout_valid && pushout_done && pushout_queue == meet_queue;
        sent = dequeue_valid && dequeue_done && dequeue_queue == meet_queue;
        if (removed && (sent || meet_clean)) begin
          fail($sformatf(
               "queue %0d (%0d frames): pushout done in cycle %0d, when its port dequeued the same queue%s",
               meet_queue,
               meet_frames,
               cycle - 1,
               sent ? " and the dequeue was done too" : ""
               ));
        end
        if (sent) meet_dequeue_done++;
        else if (meet_clean) begin
          fail($sformatf(
               "queue %0d (%0d frames): dequeue met a pushout in cycle %0d and was not done",
               meet_queue,
               meet_frames,
               cycle - 1
               ));
        end
        meet_pending = 1'b0;
      end
      if (dequeue_request_valid && pushout_request_valid &&
          dequeue_request_queue == pushout_request_queue) begin
        meet_pending = 1'b1;
        meet_queue = dequeue_request_queue;
        meet_frames = queue_frames[meet_queue];
        meet_clean = !(pushout_valid && pushout_done && pushout_queue == meet_queue) &&
            pushout_last[meet_queue] < cycle - 5;
        meet_count++;
        if (!meet_clean) meet_stale++;
        else if (meet_frames == 1) meet_one_frame++;
        if (meet_first < 0) meet_first = cycle;
        if (pushout_trace) begin
          $display("meeting cycle %0d: queue %0d with %0d frames, %0d cells%s", cycle, meet_queue,
                   meet_frames, queue_length[meet_queue], meet_clean ? "" : ", stale head");
        end
      end
    end
  end

  // PROTECTED-CLASS LATENCY
  // Counts cycles with pause low and tready high, which is where the bound applies.
  localparam int HISTORY = 32768;  // long enough for frames held behind a paused port
  localparam int LATENCY_BOUND = 64;
  localparam int INTERVALS = 16;

  longint ready_count[NUM_PORTS];
  longint ready_history[NUM_PORTS][HISTORY];
  bit presented[NUM_PORTS];
  longint frame_start[NUM_PORTS];
  longint interval_start[NUM_PORTS][INTERVALS];
  longint interval_end[NUM_PORTS][INTERVALS];
  int interval_next[NUM_PORTS];
  longint protected_last_t[NUM_PORTS];
  longint protected_last_f[NUM_PORTS];
  int latency_checked;
  int latency_skipped;
  longint latency_raw_max;
  longint latency_ready_max;
  int latency_violations;
  string latency_first_violation;
  int interval_class[NUM_PORTS][INTERVALS];
  int start_class[NUM_PORTS];
  mlw_statistic protected_latency;

  initial begin
    latency_checked = 0;
    latency_skipped = 0;
    latency_raw_max = 0;
    latency_ready_max = 0;
    latency_violations = 0;
    protected_latency = new();
    foreach (presented[p]) begin
      presented[p] = 1'b0;
      ready_count[p] = 0;
      interval_next[p] = 0;
      protected_last_t[p] = -1;
      protected_last_f[p] = -1;
      for (int i = 0; i < INTERVALS; i++) begin
        interval_start[p][i] = -1;
        interval_end[p][i] = -1;
      end
    end
  end

  function automatic void check_latency(int port, mlw_frame f, longint first);
    longint t = f.last_cycle;
    longint e;
    longint starts[$];
    longint ends[$];
    longint ready;
    int last = (interval_next[port] + INTERVALS - 1) % INTERVALS;

    // An earlier protected-class frame still waiting at T voids the bound
    if (protected_last_t[port] >= 0 && protected_last_t[port] < t && protected_last_f[port] > t) begin
      latency_skipped++;
      return;
    end
    foreach (scoreboard.waiting[port].items[i]) begin
      mlw_frame other = scoreboard.waiting[port].items[i];
      if (other != f && other.class_id == NUM_CLASSES - 1 && other.last_cycle < t) begin
        latency_skipped++;
        return;
      end
    end

    for (int i = 0; i < INTERVALS; i++) begin
      starts.push_back(interval_start[port][i]);
      ends.push_back(interval_end[port][i]);
    end
    e = protected_window_end(t, APPEND_BOUND, TURNOVER_GAP, starts, ends);
    if (first - e >= HISTORY) begin
      fail($sformatf(
           "port %0d: protected %s first beat at cycle %0d, %0d cycles after E (cycle %0d)",
           port,
           frame_name(
               f
           ),
           first,
           first - e,
           e
           ));
    end
    ready = ready_count[port] - ready_history[port][e%HISTORY];
    if (ready > LATENCY_BOUND) begin
      latency_violations++;
      if (latency_violations == 1) begin
        latency_first_violation = $sformatf(
            "port %0d: protected %s, tlast in at cycle %0d, E %0d, first beat at %0d: %0d ready cycles, bound %0d, after a class %0d frame sent from cycle %0d to %0d",
            port,
            frame_name(
                f
            ),
            t,
            e,
            first,
            ready,
            LATENCY_BOUND,
            interval_class[port][last],
            interval_start[port][last],
            interval_end[port][last]
        );
        $display("latency: %s", latency_first_violation);
      end
    end
    latency_checked++;
    protected_latency.add(first - e);
    if (first - e > latency_raw_max) latency_raw_max = first - e;
    if (ready > latency_ready_max) latency_ready_max = ready;
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!egress_pause[p] && m_axis_tready[p]) ready_count[p]++;
      ready_history[p][cycle%HISTORY] = ready_count[p];
      if (in_reset) begin
        presented[p] = 1'b0;
        continue;
      end
      if (m_axis_tvalid[p] && !presented[p]) begin
        mlw_frame f;
        f = scoreboard.lookup(frame_key(int'(m_axis_tdata[p][7:0]), int'(m_axis_tdata[p][63:32])));
        presented[p]   = 1'b1;
        frame_start[p] = cycle;
        start_class[p] = (f == null) ? -1 : f.class_id;
        if (f != null && f.class_id == NUM_CLASSES - 1) begin
          check_latency(p, f, cycle);
          protected_last_t[p] = f.last_cycle;
          protected_last_f[p] = cycle;
        end
      end
      if (m_axis_tvalid[p] && m_axis_tready[p] && m_axis_tlast[p]) begin
        presented[p] = 1'b0;
        interval_start[p][interval_next[p]] = frame_start[p];
        interval_end[p][interval_next[p]] = cycle;
        interval_class[p][interval_next[p]] = start_class[p];
        interval_next[p] = (interval_next[p] + 1) % INTERVALS;
      end
    end
  end

  // TRAFFIC
  // Frames are handed to the MACs as directed frames, a few ahead, so that every test shapes its
  // own stream.
  typedef enum int {
    FEED_NONE,
    FEED_HOT_SPOT,
    FEED_ISOLATION
  } feed_mode_e;

  localparam int BURST_MEAN_CELLS = 20;
  localparam int PROTECTED_PERCENT = 10;
  localparam real ISOLATION_LOAD = 0.85;
  localparam int ISOLATION_RESERVE = 40;

  feed_mode_e feed_mode;
  bit feeding;
  bit feed_protected;
  mlw_random source_rng[NUM_PORTS];
  int burst_left[NUM_PORTS];
  int burst_dest[NUM_PORTS];
  int burst_class[NUM_PORTS];
  int burst_bytes[NUM_PORTS];
  int hot_port[4];
  bit is_hot[NUM_PORTS];
  int hot_sources;
  int light_sources;
  real hot_load;
  real light_load;
  int burst_count;
  longint burst_cells;
  int multicast_percent;
  int multicast_frames;
  longint multicast_copies;

  function automatic int off_bytes(mlw_random r, int wire_bytes, real load);
    real u = (real'(r.next32() % 1_000_000) + 0.5) / 1.0e6;
    if (load >= 1.0) return 0;
    return int'(-$ln(u) * real'(wire_bytes) * (1.0 / load - 1.0));
  endfunction

  function automatic int burst_length(mlw_random r);
    real u = (real'(r.next32() % 1_000_000) + 0.5) / 1.0e6;
    return 1 + int'($floor($ln(u) / $ln(1.0 - 1.0 / real'(BURST_MEAN_CELLS))));
  endfunction

  function automatic int bytes_for_cells(mlw_random r, int cells);
    int low = 64 * (cells - 1) + 1;
    if (low < 64) low = 64;
    return r.range(low, 64 * cells);
  endfunction

  // Hot spots: on/off bursts to one of four outputs, back to back inside a burst
  function automatic mlw_frame hot_spot_frame(int port);
    mlw_random r = source_rng[port];
    mlw_frame f;
    int cells;
    if (port >= hot_sources) begin
      int dest;
      do dest = r.range(0, NUM_PORTS - 1); while (is_hot[dest]);
      f = traffic.make_frame(port, r.range(64, 1500), r.range(0, NUM_CLASSES - 2), 1 << dest);
      f.gap_bytes = off_bytes(r, f.length + WIRE_OVERHEAD_BYTES, light_load);
      return f;
    end
    if (burst_left[port] <= 0) begin
      burst_left[port] = burst_length(r);
      burst_dest[port] = hot_port[r.range(0, 3)];
      burst_class[port] = r.range(0, NUM_CLASSES - 2);
      burst_bytes[port] = 0;
      burst_count++;
      burst_cells += burst_left[port];
    end
    cells = r.range(1, 16);
    if (cells > burst_left[port]) cells = burst_left[port];
    f = traffic.make_frame(port, bytes_for_cells(r, cells), burst_class[port], 1 << burst_dest[port]);

    // Multicast copies go to other hot outputs only
    if (multicast_percent > 0 && r.chance(multicast_percent)) begin
      int fanout = r.range(2, 4);
      while ($countones(f.dest) < fanout) f.dest |= 1 << hot_port[r.range(0, 3)];
      multicast_frames++;
      multicast_copies += fanout;
    end
    burst_left[port] -= cells;
    burst_bytes[port] += f.length + WIRE_OVERHEAD_BYTES;
    f.gap_bytes = (burst_left[port] > 0) ? 0 : off_bytes(r, burst_bytes[port], hot_load);
    return f;
  endfunction

  // Isolation: classes 0 to 6 overload the even outputs, and four sources add protected-class
  // frames, each for its own output
  function automatic mlw_frame isolation_frame(int port);
    mlw_random r = source_rng[port];
    mlw_frame f;
    if (feed_protected && port % 4 == 1 && r.chance(PROTECTED_PERCENT)) begin
      f = traffic.make_frame(port, r.range(64, 512), NUM_CLASSES - 1, 1 << ((port + 1) % NUM_PORTS)
                             );
      return f;
    end
    f = traffic.make_frame(port, r.range(64, 2000), r.range(0, NUM_CLASSES - 2),
                           1 << (2 * r.range(0, NUM_PORTS / 2 - 1)));
    f.gap_bytes = off_bytes(r, f.length + WIRE_OVERHEAD_BYTES, ISOLATION_LOAD);
    return f;
  endfunction

  always @(posedge clk) begin
    if (feeding) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        mlw_frame f;
        f = null;
        if (traffic.directed[p].items.size() >= 2) continue;
        case (feed_mode)
          FEED_HOT_SPOT: f = hot_spot_frame(p);
          FEED_ISOLATION: f = isolation_frame(p);
          default: ;
        endcase
        if (f != null) traffic.add_directed(f);
      end
    end
  end

  // APB ACCESS
  task automatic config_write(input int addr, input int data);
    u_ports.write_register(addr, data);
    if (addr >= REG_RESERVE && addr < REG_RESERVE + 4 * NUM_QUEUES) begin
      int q = (addr - REG_RESERVE) / 4;
      reserve_old[q] = reserve_now[q];
      reserve_now[q] = data & COUNT_MASK;
      reserve_changed[q] = cycle;
    end
  endtask

  task automatic read_register(input int addr, output int data);
    u_ports.read_register(addr, data);
  endtask

  function automatic int port_register(int port, int offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * port + offset;
  endfunction

  function automatic int queue_of(int port, int class_id);
    return port * NUM_CLASSES + class_id;
  endfunction

  // COMMON STEPS
  task automatic release_reset();
    @(posedge clk);
    #(CLOCK_PERIOD * 0.4);
    rst_n = 1'b1;
    while (reset_edges < 3) @(posedge clk);
  endtask

  task automatic wait_ingress_idle();
    bit pending;
    repeat (4) @(posedge clk);
    do begin
      @(posedge clk);
      pending = ingress_idle != '1;
      foreach (traffic.directed[p]) if (traffic.directed[p].items.size() != 0) pending = 1'b1;
    end while (pending);
  endtask

  task automatic drain();
    int quiet = 0;
    feeding = 1'b0;
    wait_ingress_idle();
    pause_directed <= '0;
    while (scoreboard.outstanding != 0 && quiet < 6000) begin
      @(posedge clk);
      if (|m_axis_tvalid) quiet = 0;
      else quiet++;
    end
    repeat (200) @(posedge clk);
  endtask

  // Every copy is sent once or counted, and the counters match what the ports saw
  int drops_read[NUM_QUEUES];
  int pushouts_read[NUM_QUEUES];
  longint drop_sum;
  longint pushout_sum;

  task automatic check_statistics();
    int value;
    scoreboard.close_out();
    drop_sum = 0;
    pushout_sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      read_register(REG_DROP_COUNT + 4 * q, drops_read[q]);
      read_register(REG_PUSHOUT_COUNT + 4 * q, pushouts_read[q]);
      drop_sum += drops_read[q];
      pushout_sum += pushouts_read[q];
      if (drops_read[q] + pushouts_read[q] != scoreboard.missing[q]) begin
        fail($sformatf(
             "queue %0d: DROP_COUNT %0d and PUSHOUT_COUNT %0d, but %0d copies never left",
             q,
             drops_read[q],
             pushouts_read[q],
             scoreboard.missing[q]
             ));
      end
      if (pushouts_read[q] != pushout_seen[q]) begin
        fail($sformatf(
             "queue %0d: PUSHOUT_COUNT %0d, but %0d pushouts were done",
             q,
             pushouts_read[q],
             pushout_seen[q]
             ));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      read_register(port_register(p, REG_RX_FRAMES), value);
      if (value != scoreboard.rx_frames[p]) begin
        fail($sformatf("RX_FRAMES[%0d] reads %0d, %0d frames went in", p, value,
                       scoreboard.rx_frames[p]));
      end
      read_register(port_register(p, REG_TX_FRAMES), value);
      if (value != scoreboard.tx_frames[p]) begin
        fail($sformatf("TX_FRAMES[%0d] reads %0d, %0d frames left", p, value,
                       scoreboard.tx_frames[p]));
      end
    end
    read_register(REG_FREE_CELLS, value);
    if (value != NUM_CELLS) fail($sformatf("FREE_CELLS reads %0d after the drain", value));
    read_register(REG_FREE_ENTRIES, value);
    if (value != NUM_CELLS) fail($sformatf("FREE_ENTRIES reads %0d after the drain", value));
    figure("copies dropped and pushed out, from DROP_COUNT and PUSHOUT_COUNT", $sformatf(
           "%0d and %0d of %0d", drop_sum, pushout_sum, offered_copies()));
  endtask

  function automatic longint offered_copies();
    return longint'(scoreboard.missing_total()) + scoreboard.frames_out;
  endfunction

  // Replay the ports' events through the model, which must allow every loss the block showed
  task automatic run_model();
    int fates[longint];
    scoreboard.observed_fates(fates);
    model.observed = fates;
    model.follow_observed = 1'b1;
    model.pushout_events = 1'b1;
    model.length_margin = cell_count(FRAME_MAX_BYTES) + 8;
    if (!$value$plusargs("MODEL_TRACE_FROM=%d", model.trace_from)) model.trace_from = -1;
    if (!$value$plusargs("MODEL_TRACE_TO=%d", model.trace_to)) model.trace_to = model.trace_from + 2000;
    model.run(scoreboard.events);
    figure("model following the ports, drops and pushouts", $sformatf(
           "%0d and %0d, %0d pushouts of copies it had dropped", model.dropped_copies,
           model.pushouts, model.unplaced_pushouts));
    figure("admission decisions checked exactly, first cells and later cells", $sformatf(
           "%0d of %0d and %0d of %0d",
           model.decisions - model.uncertain_first,
           model.decisions,
           model.cell_decisions - (model.uncertain_decisions - model.uncertain_first),
           model.cell_decisions
           ));
    figure("pushouts where the model's pool was above the headroom by more than the margin", $sformatf(
           "%0d, largest shared free %0d", model.pushouts_above_headroom,
           model.worst_pushout_shared_free));
  endtask

  task automatic report_model();
    if (model.failures.size() != 0) begin
      foreach (model.failures[i]) if (i < 20) $display("model: %s", model.failures[i]);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (model.drop_count[q] != drops_read[q] || model.pushout_count[q] != pushouts_read[q]) begin
          $display("model: queue %0d, block %0d drops and %0d pushouts, model %0d and %0d", q,
                   drops_read[q], pushouts_read[q], model.drop_count[q], model.pushout_count[q]);
        end
      end
      fail($sformatf("model: %s (%0d findings)", model.failures[0], model.failures.size()));
    end
  endtask

  task automatic check_model();
    run_model();
    report_model();
  endtask

  function automatic real victim_ratio();
    return (ratio_count == 0) ? 0.0 : ratio_sum / real'(ratio_count);
  endfunction

  task automatic pass();
    $display("RESULT %s PASS", test_name);
    $finish;
  endtask

  task automatic set_sinks(mlw_sink_mode_e mode);
    foreach (setup.sink_mode[p]) setup.sink_mode[p] = mode;
  endtask

  task automatic run_feed(feed_mode_e mode, int cycles);
    feed_mode = mode;
    feeding = 1'b1;
    traffic_enable <= 1'b1;
    repeat (cycles) @(posedge clk);
  endtask

  // USE CASE 2
  task automatic test_hot_spot(input int cycles);
    mlw_pushout_model exact;
    mlw_pushout_model quasi;
    real loss;
    real loss_exact;
    real loss_quasi;
    real difference;
    longint offered;
    watchdog_limit = longint'(cycles) + 200_000;
    set_sinks(SINK_MAC);
    hot_port = '{0, NUM_PORTS / 4 + 1, NUM_PORTS / 2 + 2, NUM_PORTS - 1};
    foreach (hot_port[i]) is_hot[hot_port[i]] = 1'b1;
    light_sources = (NUM_PORTS > 8) ? NUM_PORTS / 4 : 1;
    hot_sources = NUM_PORTS - light_sources;
    hot_load = 4.0 * 1.5 / real'(hot_sources);
    light_load = 0.2 * real'(NUM_PORTS - 4) / real'(light_sources);
    run_feed(FEED_HOT_SPOT, cycles);
    drain();
    check_statistics();

    // Loss against exact and quasi pushout in the model, on the same arrivals and departures
    offered = offered_copies();
    exact = new(NUM_PORTS, NUM_CLASSES, NUM_CELLS, VICTIM_EXACT);
    exact.replay(scoreboard.events);
    quasi = new(NUM_PORTS, NUM_CLASSES, NUM_CELLS, VICTIM_QUASI);
    quasi.replay(scoreboard.events);
    loss = real'(scoreboard.missing_total()) / real'(offered);
    loss_exact = real'(exact.lost_copies()) / real'(offered);
    loss_quasi = real'(quasi.lost_copies()) / real'(offered);
    difference = (loss_exact > 0.0) ? (loss - loss_exact) / loss_exact : 1.0;
    figure("offered load", $sformatf(
           "%0d frames in %0d bursts of %.1f cells on average, hot sources at %.0f%%, light at %.0f%%",
           offered,
           burst_count,
           real'(burst_cells) / real'(burst_count),
           100.0 * hot_load,
           100.0 * light_load
           ));
    figure("frame loss of the block", $sformatf(
           "%.4f (%0d of %0d)", loss, scoreboard.missing_total(), offered));
    figure("frame loss of the model, exact pushout", $sformatf(
           "%.4f (%0d dropped, %0d pushed out, %0d departures replaced)",
           loss_exact,
           exact.dropped_copies,
           exact.pushouts,
           exact.substitutions
           ));
    figure("frame loss of the model, quasi pushout", $sformatf(
           "%.4f (%0d dropped, %0d pushed out), mean victim to longest %.3f",
           loss_quasi,
           quasi.dropped_copies,
           quasi.pushouts,
           quasi.mean_victim_ratio()
           ));
    figure("block loss relative to exact pushout", $sformatf("%.1f%%, limit 10%%", 100.0 * difference));
    figure("mean ratio of victim length to longest queue length at each pushout", $sformatf(
           "%.3f over %0d pushouts, target 0.9", victim_ratio(), ratio_count));
    if (exact.lost_copies() == 0) fail("the model lost no frame, so the buffer never filled");
    if (difference > 0.10 || difference < -0.10) begin
      fail($sformatf(
           "frame loss %.4f differs from exact pushout's %.4f by %.1f%%",
           loss,
           loss_exact,
           100.0 * difference
           ));
    end
    check_model();
    pass();
  endtask

  // USE CASE 3
  task automatic test_isolation(input int cycles);
    int protected_sent = 0;
    int protected_lost = 0;
    watchdog_limit = longint'(cycles) + 200_000;
    set_sinks(SINK_MAC);

    // Reserves on the overloaded outputs, so that pushouts work against them
    for (int p = 0; p < NUM_PORTS; p += 2) begin
      for (int c = 0; c < 3; c++) config_write(REG_RESERVE + 4 * queue_of(p, c), ISOLATION_RESERVE);
    end
    feed_protected = 1'b1;
    run_feed(FEED_ISOLATION, cycles);
    drain();
    check_statistics();
    foreach (scoreboard.frames[key]) begin
      mlw_frame f = scoreboard.frames[key];
      if (f.class_id != NUM_CLASSES - 1 || !f.received) continue;
      protected_sent++;
      if (f.missing != 0) protected_lost++;
    end
    figure("protected-class frames lost", $sformatf("%0d of %0d", protected_lost, protected_sent));
    figure("protected-class first beat after E", $sformatf(
           "%s, %0d frames checked, %0d over the bound, %0d skipped behind an earlier protected frame",
           protected_latency.text(),
           latency_checked,
           latency_violations,
           latency_skipped
           ));
    figure("protected-class ready cycles from E to first beat", $sformatf(
           "at most %0d, bound %0d", latency_ready_max, LATENCY_BOUND));
    figure("pushouts checked against reserves", $sformatf(
           "%0d, smallest margin over the reserve %0d cells", pushout_total, reserve_slack_min));
    if (protected_lost != 0) fail($sformatf("%0d protected-class frames lost", protected_lost));
    if (latency_violations != 0) begin
      fail($sformatf(
           "%0d protected-class frames over the latency bound, first %s",
           latency_violations,
           latency_first_violation
           ));
    end
    if (protected_sent == 0 || latency_checked == 0) fail("no protected-class frame was measured");
    if (pushout_total == 0) fail("no pushout happened, so classes 0 to 6 were not overloaded");
    check_model();
    pass();
  endtask

  // PUSHOUT DISABLED AND ENABLED AGAIN
  task automatic test_pushout_toggle(input int cycles);
    longint start_count;
    longint during_count;
    longint later_count;
    watchdog_limit = 3 * longint'(cycles) + 200_000;
    set_sinks(SINK_MAC);
    feed_protected = 1'b0;
    run_feed(FEED_ISOLATION, cycles);
    start_count = pushout_total;
    disable_pushout();
    repeat (cycles) @(posedge clk);
    during_count = pushout_total - start_count;
    pushout_forbidden_until = cycle + 3;
    config_write(REG_CONTROL, 1);
    repeat (cycles) @(posedge clk);
    later_count = pushout_total - start_count - during_count;
    drain();
    check_statistics();
    figure("pushouts before the disable, while disabled and after the enable", $sformatf(
           "%0d, %0d, %0d", start_count, during_count, later_count));
    if (start_count == 0 || later_count == 0) begin
      fail("no pushout before the disable or after the enable");
    end
    check_model();
    pass();
  endtask

  // RESERVES REWRITTEN WHILE FULL
  task automatic test_reserve_rewrite(input int cycles);
    int values[4] = '{0, 8, 64, 300};
    int writes = 0;
    watchdog_limit = longint'(cycles) + 200_000;
    set_sinks(SINK_MAC);
    hot_port = '{0, NUM_PORTS / 4 + 1, NUM_PORTS / 2 + 2, NUM_PORTS - 1};
    foreach (hot_port[i]) is_hot[hot_port[i]] = 1'b1;
    light_sources = (NUM_PORTS > 8) ? NUM_PORTS / 4 : 1;
    hot_sources = NUM_PORTS - light_sources;
    hot_load = 4.0 * 1.5 / real'(hot_sources);
    light_load = 0.2 * real'(NUM_PORTS - 4) / real'(light_sources);
    run_feed(FEED_HOT_SPOT, cycles / 2);
    while (cycle < cycles) begin
      int q = queue_of(hot_port[rng.range(0, 3)], rng.range(0, NUM_CLASSES - 2));
      config_write(REG_RESERVE + 4 * q, values[rng.range(0, 3)]);
      writes++;
      repeat (rng.range(20, 400)) @(posedge clk);
    end
    drain();
    check_statistics();
    figure("RESERVE writes under a full buffer", $sformatf(
           "%0d, %0d pushouts checked, smallest margin over the reserve %0d cells",
           writes,
           pushout_total,
           reserve_slack_min
           ));
    if (pushout_total == 0) fail("no pushout happened, so the buffer never filled");
    check_model();
    pass();
  endtask

  // Frames filled in at one beat per cycle
  task automatic fill(int port, int count, int length, int class_id, int dest);
    for (int i = 0; i < count; i++)
      traffic.add_directed(traffic.make_frame(port, length, class_id, 1 << dest));
  endtask

  // THE VICTIM IS THE ARRIVING FRAME'S OWN QUEUE
  task automatic test_own_queue();
    int victim = queue_of(1, 0);
    int other = 0;
    watchdog_limit = 400_000;
    set_sinks(SINK_MAC);
    pause_directed <= 1 << 1;
    traffic.paced = 1'b1;
    traffic_enable <= 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) fill(p, 4096 / NUM_PORTS / 4, 1000, 0, 1);
    wait_ingress_idle();
    foreach (pushout_seen[q]) if (q != victim) other += pushout_seen[q];
    figure("pushouts of the arrivals' own queue and of others", $sformatf(
           "%0d and %0d", pushout_seen[victim], other));
    drain();
    check_statistics();
    if (pushout_seen[victim] == 0) fail("no pushout of the arrivals' own queue");
    if (other != 0) fail($sformatf("%0d pushouts of queues that held nothing", other));

    // Pushout takes the head, so each source lost its oldest frames
    if (drops_read[victim] == 0) begin
      foreach (scoreboard.frames[key]) begin
        mlw_frame f = scoreboard.frames[key];
        mlw_frame next = scoreboard.lookup(frame_key(f.port, f.seq + 1));
        if (next != null && f.missing == 0 && next.missing != 0) begin
          fail($sformatf(
               "%s was pushed out although the older %s was sent", frame_name(next), frame_name(f)
               ));
        end
      end
    end
    check_model();
    pass();
  endtask

  // ONE PUSHOUT FREES LESS THAN THE ARRIVAL NEEDS
  task automatic test_small_victims();
    int victim = queue_of(2, 0);
    int arrival = queue_of(3, 1);
    int others;
    longint start_count;
    watchdog_limit = 400_000;
    set_sinks(SINK_MAC);
    pause_directed <= (1 << 2) | (1 << 3);
    traffic.paced = 1'b0;
    traffic_enable <= 1'b1;

    // Pool cut down by a large reserve on an idle queue, then 64-byte frames into the victim
    config_write(REG_RESERVE + 4 * queue_of(NUM_PORTS - 1, 0), 1600);
    for (int p = 0; p < NUM_PORTS / 2; p++) fill(p, 1600 / (NUM_PORTS / 2), 64, 0, 2);
    wait_ingress_idle();
    start_count = pushout_total;

    // Maximum frames into another queue, each needing many pushouts of one cell
    for (int p = NUM_PORTS / 2; p < NUM_PORTS; p++) fill(p, 24 / (NUM_PORTS / 2), 2000, 1, 3);
    wait_ingress_idle();
    others = int'(pushout_total - start_count) - pushout_seen[victim];
    figure("one-cell pushouts while maximum frames arrived", $sformatf(
           "%0d of the victim, %0d of other queues", pushout_seen[victim], others));
    drain();
    check_statistics();
    if (pushout_seen[victim] == 0) fail("no pushout of the one-cell queue");

    // The victim stays at least twice as long as any other queue, so a removal from it can never
    // lose Max to the runner-up
    if (others != 0) begin
      fail($sformatf(
           "%0d pushouts of other queues while the one-cell queue was by far the longest", others));
    end
    if (drops_read[arrival] != 0) begin
      fail($sformatf(
           "%0d maximum frames dropped while the one-cell queue could still be pushed out",
           drops_read[arrival]
           ));
    end
    check_model();
    pass();
  endtask

  // THE VICTIM'S HEAD FRAME IS IN TRANSMISSION
  task automatic test_head_in_transmission();
    int victim = queue_of(4, 0);
    longint started;
    int start_count;
    int during_count;
    mlw_frame head;
    mlw_frame next;
    watchdog_limit = 600_000;
    set_sinks(SINK_MAC);
    pause_directed <= '1;
    traffic.paced = 1'b0;
    traffic_enable <= 1'b1;

    // One source builds the victim, so its order is known
    config_write(REG_RESERVE + 4 * queue_of(NUM_PORTS - 1, 0), 1400);
    fill(0, 110, 1024, 0, 4);
    wait_ingress_idle();

    // The head starts into a slow sink
    setup.sink_mode[4] = SINK_PLAIN;
    setup.plain_ready_percent = 2;
    pause_directed <= ~(NUM_PORTS'(1) << 4);
    while (!presented[4]) @(posedge clk);
    started = cycle;
    head = scoreboard.lookup(frame_key(int'(m_axis_tdata[4][7:0]), int'(m_axis_tdata[4][63:32])));
    start_count = pushout_seen[victim];

    // Arrivals elsewhere force pushouts while the head is sent
    for (int p = 1; p < NUM_PORTS; p++) if (p != 4) fill(p, 64 / (NUM_PORTS - 2), 1024, 0, 5);
    wait_ingress_idle();
    repeat (100) @(posedge clk);
    during_count = pushout_seen[victim] - start_count;
    figure("pushouts of the victim while its head was sent", $sformatf(
           "%0d, head %s first beat at cycle %0d", during_count, frame_name(head), started));
    setup.plain_ready_percent = 60;
    drain();
    check_statistics();
    next = scoreboard.lookup(frame_key(head.port, head.seq + 1));
    if (during_count == 0) fail("no pushout of the victim while its head was in transmission");
    if (head.missing != 0 || head.delivered == 0) fail($sformatf("%s was not sent", frame_name(head)));
    if (next == null || next.missing == 0) begin
      fail($sformatf("the frame behind the head in transmission was not pushed out"));
    end
    check_model();
    pass();
  endtask

  // SHARED POOL
  task automatic read_shared_free(output int value);
    int free_cells;
    int held_cells;
    read_register(REG_FREE_CELLS, free_cells);
    read_register(REG_HELD_CELLS, held_cells);
    value = free_cells - held_cells;
  endtask

  // The reserve of an idle queue sets shared free to an exact value
  task automatic set_shared_free(int idle_queue, int target);
    int value;
    read_shared_free(value);
    config_write(REG_RESERVE + 4 * idle_queue, reserve_now[idle_queue] + value - target);
    repeat (4) @(posedge clk);
    read_shared_free(value);
    if (value != target) begin
      fail($sformatf("testbench: shared free reads %0d after setting it to %0d", value, target));
    end
  endtask

  task automatic wait_queue_frames(int q, int wanted, int limit, string what);
    int waited = 0;
    while (queue_frames[q] != wanted) begin
      @(posedge clk);
      if (++waited > limit) fail($sformatf("testbench: %s not reached in %0d cycles", what, limit));
    end
  endtask

  // DEQUEUE AND PUSHOUT MEET ON A ONE-FRAME QUEUE
  localparam int MEET_TRIALS = 144;
  localparam int MEET_WANTED = 8;
  localparam int MEET_FRAME_CELLS = 8;

  task automatic test_same_cycle_removal();
    int port = 1;
    int victim = queue_of(1, 0);
    int trigger = queue_of(2, NUM_CLASSES - 1);
    int floor_queue = queue_of(4, 0);
    int idle = queue_of(NUM_PORTS - 1, 0);
    int floor_reserve = 41;
    int trials = 0;
    int sent_after_meet = 0;
    int pushed_in_trials = 0;
    int value;
    longint start_meets;
    mlw_frame f;
    watchdog_limit = 600_000;
    set_sinks(SINK_MAC);
    pause_directed <= (NUM_PORTS'(1) << 1) | (NUM_PORTS'(1) << 4);
    traffic.paced = 1'b0;
    traffic_enable <= 1'b1;

    // The trigger queue is protected, so it is never Max, and without a reserve every cell it
    // takes comes from the shared pool. Its port runs, so the trigger cell is freed again soon
    // after the pushout it caused.
    config_write(REG_RESERVE + 4 * trigger, 0);

    // Each trial holds one frame in the victim with shared free at H + 1. One trigger cell starts
    // the pushouts, and the port is released a swept number of cycles after the trigger.
    while (trials < MEET_TRIALS && meet_one_frame < longint'(MEET_WANTED)) begin
      int delay = trials % 48;
      int pushed_before = pushout_seen[victim];
      set_shared_free(idle, HEADROOM + 1 + MEET_FRAME_CELLS);
      f = traffic.make_frame(0, 64 * MEET_FRAME_CELLS, 0, 1 << port);
      traffic.add_directed(f);
      wait_queue_frames(victim, 1, 2000, "the victim frame in its queue");
      repeat (8) @(posedge clk);
      start_meets = meet_one_frame;
      fork
        traffic.add_directed(traffic.make_frame(3, 64, NUM_CLASSES - 1, 1 << 2));
        begin
          repeat (delay) @(posedge clk);
          pause_directed[port] <= 1'b0;
        end
      join
      wait_queue_frames(victim, 0, 2000, "an empty victim queue");
      repeat (4) @(posedge clk);
      pause_directed[port] <= 1'b1;
      while (f.delivered == 0 && pushout_seen[victim] == pushed_before) @(posedge clk);
      while (scoreboard.sending[port] || m_axis_tvalid[port]) @(posedge clk);
      repeat (20) @(posedge clk);
      if (pushout_seen[victim] != pushed_before) pushed_in_trials++;
      if (meet_one_frame != start_meets) begin
        if (f.delivered == 0) fail($sformatf("%s met a pushout and was not sent", frame_name(f)));
        if (pushout_seen[victim] != pushed_before) begin
          fail($sformatf("%s met a dequeue and its queue still lost a copy", frame_name(f)));
        end
        sent_after_meet++;
      end
      trials++;
    end
    figure("dequeue and pushout requests on one queue in one cycle", $sformatf(
           "%0d, %0d after a recent pushout, %0d on a one-frame queue, %0d dequeues done, first in cycle %0d",
           meet_count,
           meet_stale,
           meet_one_frame,
           meet_dequeue_done,
           meet_first
           ));
    figure("trials", $sformatf(
           "%0d, the victim frame pushed out in %0d, sent after a meeting in %0d",
           trials,
           pushed_in_trials,
           sent_after_meet
           ));
    if (meet_one_frame == 0) fail($sformatf("no dequeue met a pushout in %0d trials", trials));

    // BACK-TO-BACK PUSHOUTS JUST ABOVE A RESERVE
    // 25 frames of two cells over a reserve of 41 leave room for exactly four removals.
    config_write(REG_RESERVE + 4 * floor_queue, floor_reserve);
    set_shared_free(idle, HEADROOM + 40);
    fill(5, 25, 100, 0, 4);
    wait_ingress_idle();
    wait_queue_frames(floor_queue, 25, 2000, "25 frames in the reserve queue");
    if (queue_length[floor_queue] != 50 || pushout_seen[floor_queue] != 0) begin
      fail($sformatf(
           "testbench: reserve queue holds %0d cells after %0d pushouts, expected 50 and none",
           queue_length[floor_queue],
           pushout_seen[floor_queue]
           ));
    end
    fork
      begin : floor_watch
        forever begin
          @(posedge clk);
          if (queue_length[floor_queue] < floor_reserve) begin
            fail($sformatf(
                 "queue %0d at %0d cells, below its reserve of %0d, at cycle %0d",
                 floor_queue,
                 queue_length[floor_queue],
                 floor_reserve,
                 cycle
                 ));
          end
        end
      end
    join_none
    read_shared_free(value);
    config_write(REG_RESERVE + 4 * idle, reserve_now[idle] + value - HEADROOM + 24);
    repeat (400) @(posedge clk);
    disable floor_watch;
    config_write(REG_WATERMARK + 4 * floor_queue, 0);
    read_register(REG_WATERMARK + 4 * floor_queue, value);
    figure("pushouts of a queue 9 cells above its reserve of 41", $sformatf(
           "%0d, longest run of consecutive cycles %0d, %0d cells left",
           pushout_seen[floor_queue],
           pushout_longest_run[floor_queue],
           value
           ));
    if (pushout_seen[floor_queue] != 4 || value != 42) begin
      fail($sformatf(
           "queue %0d: %0d pushouts leave %0d cells, expected 4 leaving 42",
           floor_queue,
           pushout_seen[floor_queue],
           value
           ));
    end

    config_write(REG_RESERVE + 4 * idle, 0);
    drain();
    check_statistics();
    check_model();
    pass();
  endtask

  // RESERVES HELD WITH MAX NOT ELIGIBLE
  task automatic test_max_paused_reserves();
    int reserve = (NUM_CELLS - NUM_PORTS * PROTECTED_RESERVE - 160) / (7 * NUM_PORTS) - 2;
    int protected_frames = PROTECTED_RESERVE / 8;
    int protected_sent = 0;
    int protected_lost = 0;
    int value;
    watchdog_limit = 400_000;
    set_sinks(SINK_MAC);
    pause_directed <= '1;
    traffic.paced = 1'b0;
    traffic_enable <= 1'b1;

    // Every class 0 to 6 queue ends one two-cell frame above its reserve, behind an 8-cell head,
    // so no key is above zero.
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q % NUM_CLASSES != NUM_CLASSES - 1) config_write(REG_RESERVE + 4 * q, reserve);
    end
    for (int s = 0; s < NUM_PORTS; s++) begin
      int dest = (s + 1) % NUM_PORTS;
      for (int c = 0; c < NUM_CLASSES - 1; c++) begin
        fill(s, 1, 512, c, dest);
        fill(s, reserve - 8, 64, c, dest);
        fill(s, 1, 100, c, dest);
      end
    end
    wait_ingress_idle();
    repeat (50) @(posedge clk);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q % NUM_CLASSES == NUM_CLASSES - 1) continue;
      if (queue_length[q] != reserve + 2 || queue_frames[q] != reserve - 6) begin
        fail($sformatf(
             "testbench: queue %0d holds %0d cells in %0d frames after the fill, expected %0d in %0d",
             q,
             queue_length[q],
             queue_frames[q],
             reserve + 2,
             reserve - 6
             ));
      end
    end
    read_register(REG_MAX_QUEUE, value);
    figure("after the fill", $sformatf(
           "RESERVE %0d on every class 0 to 6 queue, MAX_QUEUE %0d with key %0d, %0d pushouts",
           reserve,
           value & 'h7F,
           (value >> 16) & 'h1FFF,
           pushout_total
           ));
    if (((value >> 16) & 'h1FFF) != 0 || pushout_total != 0) begin
      fail($sformatf("key[Max] %0d and %0d pushouts with no queue eligible",
                     (value >> 16) & 'h1FFF, pushout_total));
    end

    // Overload on classes 0 to 6 with every port still paused, and protected frames within
    // their reserve spread through it
    traffic.paced = 1'b1;
    for (int s = 0; s < NUM_PORTS; s++) begin
      mlw_random r = source_rng[s];
      int next_protected = 0;
      for (int i = 0; i < 24; i++) begin
        if (next_protected < protected_frames && i % 5 == 3) begin
          fill(s, 1, 512, NUM_CLASSES - 1, (s + 2) % NUM_PORTS);
          next_protected++;
        end
        traffic.add_directed(traffic.make_frame(s, r.range(64, 1500), r.range(0, NUM_CLASSES - 2),
                                                1 << r.range(0, NUM_PORTS - 1)));
      end
      while (next_protected < protected_frames) begin
        fill(s, 1, 512, NUM_CLASSES - 1, (s + 2) % NUM_PORTS);
        next_protected++;
      end
    end
    wait_ingress_idle();
    repeat (200) @(posedge clk);
    read_register(REG_MAX_QUEUE, value);
    figure("at the end of the overload", $sformatf(
           "MAX_QUEUE %0d with key %0d, %0d pushouts, smallest margin over the reserve %0d cells",
           value & 'h7F,
           (value >> 16) & 'h1FFF,
           pushout_total,
           reserve_slack_min
           ));
    drain();
    check_statistics();
    foreach (scoreboard.frames[key]) begin
      mlw_frame f = scoreboard.frames[key];
      if (f.class_id != NUM_CLASSES - 1 || !f.received) continue;
      protected_sent++;
      if (f.missing != 0) protected_lost++;
    end
    figure("protected-class frames lost", $sformatf("%0d of %0d", protected_lost, protected_sent));
    if (protected_lost != 0) fail($sformatf("%0d protected-class frames lost", protected_lost));
    if (protected_sent != NUM_PORTS * protected_frames) begin
      fail($sformatf("testbench: %0d protected-class frames went in, expected %0d", protected_sent,
                     NUM_PORTS * protected_frames));
    end
    if (drop_sum == 0) fail("no copy was dropped, so the shared pool never ran out");
    check_model();
    pass();
  endtask

  // USE CASE 2 WITH MULTICAST
  task automatic test_hot_spot_multicast(input int cycles);
    mlw_pushout_model exact;
    mlw_pushout_model quasi;
    real loss;
    real loss_exact;
    real loss_quasi;
    real difference;
    real copies_per_frame;
    longint offered;
    watchdog_limit = longint'(cycles) + 200_000;
    set_sinks(SINK_MAC);
    hot_port = '{0, NUM_PORTS / 4 + 1, NUM_PORTS / 2 + 2, NUM_PORTS - 1};
    foreach (hot_port[i]) is_hot[hot_port[i]] = 1'b1;
    light_sources = (NUM_PORTS > 8) ? NUM_PORTS / 4 : 1;
    hot_sources = NUM_PORTS - light_sources;

    // A quarter of the hot frames carry 2 to 4 copies, so the source load is cut to keep each hot
    // output at 1.5 times line rate.
    multicast_percent = 25;
    copies_per_frame = 1.0 + 0.25 * 2.0;
    hot_load = 4.0 * 1.5 / real'(hot_sources) / copies_per_frame;
    light_load = 0.2 * real'(NUM_PORTS - 4) / real'(light_sources);
    run_feed(FEED_HOT_SPOT, cycles);
    drain();
    check_statistics();

    offered = offered_copies();
    exact = new(NUM_PORTS, NUM_CLASSES, NUM_CELLS, VICTIM_EXACT);
    exact.replay(scoreboard.events);
    quasi = new(NUM_PORTS, NUM_CLASSES, NUM_CELLS, VICTIM_QUASI);
    quasi.replay(scoreboard.events);
    loss = real'(scoreboard.missing_total()) / real'(offered);
    loss_exact = real'(exact.lost_copies()) / real'(offered);
    loss_quasi = real'(quasi.lost_copies()) / real'(offered);
    difference = (loss_exact > 0.0) ? (loss - loss_exact) / loss_exact : 1.0;
    figure("offered load", $sformatf(
           "%0d copies, %0d multicast frames with %0d copies, %0d bursts, hot sources at %.0f%%",
           offered,
           multicast_frames,
           multicast_copies,
           burst_count,
           100.0 * hot_load
           ));
    figure("copy loss of the block", $sformatf(
           "%.4f (%0d of %0d)", loss, scoreboard.missing_total(), offered));
    figure("copy loss of the model, exact pushout", $sformatf(
           "%.4f (%0d dropped, %0d pushed out, %0d of %0d departures replaced, %0d idle)",
           loss_exact,
           exact.dropped_copies,
           exact.pushouts,
           exact.substitutions,
           scoreboard.frames_out,
           exact.idle_sends
           ));
    figure("copy loss of the model, quasi pushout", $sformatf(
           "%.4f (%0d dropped, %0d pushed out), mean victim to longest %.3f",
           loss_quasi,
           quasi.dropped_copies,
           quasi.pushouts,
           quasi.mean_victim_ratio()
           ));
    figure("block loss relative to exact pushout", $sformatf("%.1f%%, limit 10%%", 100.0 * difference));
    figure("mean ratio of victim length to longest queue length at each pushout", $sformatf(
           "%.3f over %0d pushouts, target 0.9", victim_ratio(), ratio_count));

    // The model keeps no replicator FIFO and appends a frame's copies at once, and a departure
    // it cannot match is replaced, so many replacements make the comparison unfair.
    if (exact.substitutions * 10 > scoreboard.frames_out) begin
      $display("NOTE %s: the model replaced %0d of %0d departures, so the loss comparison is weak",
               test_name, exact.substitutions, scoreboard.frames_out);
    end
    if (multicast_frames == 0) fail("no multicast frame was offered");
    if (exact.lost_copies() == 0) fail("the model lost no copy, so the buffer never filled");
    if (difference > 0.10 || difference < -0.10) begin
      fail($sformatf(
           "copy loss %.4f differs from exact pushout's %.4f by %.1f%%",
           loss,
           loss_exact,
           100.0 * difference
           ));
    end
    check_model();
    pass();
  endtask

  // PUSHOUT AND DEQUEUE OF ONE TRIAL
  int trial_victim;
  int trial_sender;
  longint trial_first_pushout;
  longint trial_dequeue;

  always @(posedge clk) begin
    if (!in_reset && trial_victim >= 0) begin
      if (pushout_valid && pushout_done && pushout_queue == trial_victim && trial_first_pushout < 0)
        trial_first_pushout = cycle;
      if (dequeue_valid && dequeue_done && dequeue_queue == trial_sender && trial_dequeue < 0)
        trial_dequeue = cycle;
    end
  end

  // Status reads taken while the block is quiet also go to the model, which must agree exactly
  task automatic read_shared_free_checked(output int value);
    int free_cells;
    int held_cells;
    read_register(REG_FREE_CELLS, free_cells);
    scoreboard.log_register(EV_CHECK, REG_FREE_CELLS, free_cells, cycle);
    read_register(REG_HELD_CELLS, held_cells);
    scoreboard.log_register(EV_CHECK, REG_HELD_CELLS, held_cells, cycle);
    value = free_cells - held_cells;
  endtask

  task automatic read_shared_entries(output int value);
    int free_entries;
    int held_entries;
    read_register(REG_FREE_ENTRIES, free_entries);
    read_register(REG_HELD_ENTRIES, held_entries);
    value = free_entries - held_entries;
  endtask

  // EGRESS RELEASE WHILE A PUSHOUT IS IN FLIGHT
  localparam int RELEASE_TRIALS = 96;
  localparam int RELEASE_DELAYS = 32;
  localparam int RELEASE_FRAME_BYTES = 100;  // two cells, for the victim and the released frames
  localparam int RELEASE_WINDOW = 8;

  task automatic test_release_during_pushout();
    int victim = queue_of(1, 0);
    int trigger = queue_of(2, NUM_CLASSES - 1);
    int sender = queue_of(4, 0);
    int idle = queue_of(NUM_PORTS - 1, 0);
    int sender_frames = RELEASE_TRIALS + 8;
    int victim_frames = 2 * RELEASE_TRIALS + 48;
    int offsets[$];
    int wrong_count = 0;
    int wrong_free = 0;
    int near = 0;
    string first_wrong;
    mlw_pushout_model exact;
    watchdog_limit = 1_000_000;
    set_sinks(SINK_MAC);
    pause_directed <= (NUM_PORTS'(1) << 1) | (NUM_PORTS'(1) << 2) | (NUM_PORTS'(1) << 4);
    traffic.paced = 1'b0;
    traffic_enable <= 1'b1;

    // The sender's frames are charged to its reserve, so releasing one leaves shared free as it
    // is. The trigger queue has no reserve, so its cell comes from the shared pool.
    config_write(REG_RESERVE + 4 * trigger, 0);
    config_write(REG_RESERVE + 4 * sender, 2 * sender_frames);
    fill(5, sender_frames, RELEASE_FRAME_BYTES, 0, 4);
    for (int i = 0; i < victim_frames; i++) fill((i % 2 == 0) ? 0 : 6, 1, RELEASE_FRAME_BYTES, 0, 1);
    wait_ingress_idle();
    repeat (50) @(posedge clk);
    if (queue_length[sender] != 2 * sender_frames || queue_length[victim] != 2 * victim_frames) begin
      fail($sformatf(
           "testbench: sender and victim hold %0d and %0d cells after the fill, expected %0d and %0d",
           queue_length[sender],
           queue_length[victim],
           2 * sender_frames,
           2 * victim_frames
           ));
    end

    // Each trial sets shared free to H + 1, so one trigger cell asks for exactly one pushout of
    // two cells. The sender's port is released a swept number of cycles after the trigger.
    for (int trial = 0; trial < RELEASE_TRIALS; trial++) begin
      int delay = trial % RELEASE_DELAYS;
      int pushed_before = pushout_seen[victim];
      int pushed;
      int shared;
      int entries;
      set_shared_free(idle, HEADROOM + 1);
      read_shared_entries(entries);
      if (entries <= 2 * NUM_PORTS + 8) begin
        fail($sformatf("testbench: shared entries %0d, close to the entry headroom", entries));
      end
      trial_first_pushout = -1;
      trial_dequeue = -1;
      trial_sender = sender;
      trial_victim = victim;
      fork
        traffic.add_directed(traffic.make_frame(3, 64, NUM_CLASSES - 1, 1 << 2));
        begin
          repeat (delay) @(posedge clk);
          pause_directed[4] <= 1'b0;
          repeat (4) @(posedge clk);
          pause_directed[4] <= 1'b1;
        end
      join
      repeat (40) @(posedge clk);
      while (scoreboard.sending[4] || m_axis_tvalid[4]) @(posedge clk);
      repeat (40) @(posedge clk);
      trial_victim = -1;
      pushed = pushout_seen[victim] - pushed_before;
      read_shared_free_checked(shared);
      if (trial_first_pushout >= 0 && trial_dequeue >= 0 &&
          trial_dequeue >= trial_first_pushout - RELEASE_WINDOW &&
          trial_dequeue <= trial_first_pushout + RELEASE_WINDOW)
        near++;
      if (pushed != 1 || shared != HEADROOM + 2) begin
        offsets.push_back(int'(trial_dequeue - trial_first_pushout));
        if (wrong_count == 0 && wrong_free == 0) begin
          first_wrong = $sformatf(
              "trial %0d (port released %0d cycles after the trigger, dequeue %0d cycles after the pushout): %0d pushouts, shared free %0d, expected one pushout and %0d",
              trial,
              delay,
              trial_dequeue - trial_first_pushout,
              pushed,
              shared,
              HEADROOM + 2
          );
        end
        if (pushed != 1) wrong_count++;
        else wrong_free++;
      end
    end
    figure("sender dequeues near the victim's pushout", $sformatf(
           "%0d of %0d trials within %0d cycles", near, RELEASE_TRIALS, RELEASE_WINDOW));
    begin
      string text = "";
      foreach (offsets[i]) text = {text, $sformatf(" %0d", offsets[i])};
      figure("sender dequeue cycle less pushout cycle in the wrong trials", text);
    end
    figure("trials with other than one pushout, with the wrong shared free", $sformatf(
           "%0d, %0d", wrong_count, wrong_free));
    config_write(REG_RESERVE + 4 * idle, 0);
    drain();
    check_statistics();

    // Exact pushout on the same events, with the shared free read after every trial
    exact = new(NUM_PORTS, NUM_CLASSES, NUM_CELLS, VICTIM_EXACT);
    exact.replay(scoreboard.events);
    figure("pushouts of the block and of the model with exact pushout, status reads that differ", $sformatf(
           "%0d and %0d, %0d of %0d", pushout_total, exact.pushouts, exact.failures.size(),
           exact.checks_done));
    if (wrong_count != 0 || wrong_free != 0) begin
      fail($sformatf("%0d of %0d trials wrong, first %s", wrong_count + wrong_free, RELEASE_TRIALS,
                     first_wrong));
    end
    if (near == 0) begin
      fail($sformatf("no dequeue of the sender came within %0d cycles of a pushout", RELEASE_WINDOW));
    end

    if (exact.failures.size() != 0) fail($sformatf("exact pushout model: %s", exact.failures[0]));
    check_model();
    pass();
  endtask

  // RESERVES REWRITTEN UNDER TAIL DROP WITH FRAMES IN FLIGHT
  localparam int FLIGHT_SPARE = 200;
  localparam int FLIGHT_WRITE_DELAY = 500;  // about half of a paced maximum frame
  localparam int RESERVE_RAISE = 256;  // eight maximum frames
  localparam int CUT_SHARED_FREE = 40;
  localparam int CUT_DELAY = 200;  // about six cells of each exempt frame

  // Maximum frames into the paused ports until shared free is a little above a target
  task automatic fill_pool(int target);
    int value;
    int frames;
    read_shared_free(value);
    frames = (value - target - 2 * MAX_FRAME_CELLS) / MAX_FRAME_CELLS;
    traffic.paced = 1'b0;
    for (int i = 0; i < frames; i++) fill(i % NUM_PORTS, 1, FRAME_MAX_BYTES, 0, (i + 1) % NUM_PORTS);
    wait_ingress_idle();
    repeat (50) @(posedge clk);
  endtask

  // Pushout off, and the monitor fails any pushout from the next cycle on
  task automatic disable_pushout();
    config_write(REG_CONTROL, 0);
    pushout_forbidden_from = cycle + 1;
    pushout_forbidden_until = longint'(1) << 62;
  endtask

  // Every egress port paused into MAC sinks, traffic on and pushout off
  task automatic start_paused_tail_drop(longint limit);
    watchdog_limit = limit;
    set_sinks(SINK_MAC);
    pause_directed <= '1;
    traffic_enable <= 1'b1;
    disable_pushout();
  endtask

  // Paced frames that keep the pool at its tail-drop limit
  task automatic load_pool(int first_source, int last_source, int count, int class_id);
    for (int s = first_source; s <= last_source; s++) begin
      for (int i = 0; i < count; i++) begin
        traffic.add_directed(traffic.make_frame(s, source_rng[s].range(1000, 1500), class_id,
                                                1 << ((s + 1) % NUM_PORTS)));
      end
    end
  endtask

  task automatic test_tail_drop_reserves();
    int idle = queue_of(NUM_PORTS - 1, 0);
    int exempt_queue = queue_of(NUM_PORTS - 2, 1);
    int group = NUM_PORTS / 2;
    int exempt_count = NUM_PORTS / 4;
    int exempt_reserve = MAX_FRAME_CELLS * exempt_count + 64;
    mlw_frame raised[$];
    mlw_frame exempt[$];
    int raised_lost = 0;
    int exempt_lost = 0;
    longint raise_cycle;
    longint cut_cycle;
    string first_lost;
    start_paused_tail_drop(600_000);

    // RAISE
    // Half the sources start a maximum frame with room for all of them, the rest follow and
    // fill the pool to its limit, and an idle reserve is raised while the first frames arrive.
    fill_pool(MAX_FRAME_CELLS * group + FLIGHT_SPARE);
    set_shared_free(idle, MAX_FRAME_CELLS * group + FLIGHT_SPARE);
    traffic.paced = 1'b1;
    for (int s = 0; s < group; s++) begin
      raised.push_back(traffic.make_frame(s, FRAME_MAX_BYTES, 1, 1 << ((s + 1) % NUM_PORTS)));
      traffic.add_directed(raised[s]);
    end
    repeat (150) @(posedge clk);
    load_pool(group, NUM_PORTS - 1, 3, 2);
    repeat (FLIGHT_WRITE_DELAY - 150) @(posedge clk);
    raise_cycle = cycle;
    config_write(REG_RESERVE + 4 * idle, reserve_now[idle] + RESERVE_RAISE);
    wait_ingress_idle();
    config_write(REG_RESERVE + 4 * idle, 0);
    drain();
    pause_directed <= '1;
    foreach (raised[i]) begin
      if (raised[i].delivered != 0) continue;
      if (raised_lost == 0) first_lost = frame_name(raised[i]);
      raised_lost++;
    end
    figure("frames in flight lost at the reserve raise", $sformatf(
           "%0d of %0d, raise in cycle %0d", raised_lost, raised.size(), raise_cycle));

    // CUT
    // Frames exempt on a reserve with little to spare are in flight when it is cut to zero. Maximum
    // frames on other queues then start into the shared cells that the cut set free.
    config_write(REG_RESERVE + 4 * exempt_queue, exempt_reserve);
    fill_pool(CUT_SHARED_FREE);
    set_shared_free(idle, CUT_SHARED_FREE);
    traffic.paced = 1'b1;
    for (int s = 0; s < exempt_count; s++) begin
      exempt.push_back(traffic.make_frame(s, FRAME_MAX_BYTES, 1, 1 << (NUM_PORTS - 2)));
      traffic.add_directed(exempt[s]);
    end
    repeat (CUT_DELAY) @(posedge clk);
    cut_cycle = cycle;
    config_write(REG_RESERVE + 4 * exempt_queue, 0);
    for (int s = exempt_count; s < NUM_PORTS; s++) begin
      fill(s, 2, FRAME_MAX_BYTES, 2, (s + 1) % NUM_PORTS);
    end
    wait_ingress_idle();
    config_write(REG_RESERVE + 4 * idle, 0);
    drain();
    check_statistics();

    foreach (exempt[i]) begin
      if (exempt[i].delivered != 0) continue;
      if (raised_lost + exempt_lost == 0) first_lost = frame_name(exempt[i]);
      exempt_lost++;
    end
    figure("frames in flight lost at the reserve cut", $sformatf(
           "%0d of %0d, cut in cycle %0d", exempt_lost, exempt.size(), cut_cycle));

    // Both groups were admitted well inside the limits
    run_model();
    foreach (raised[i]) require_certain(raised[i]);
    foreach (exempt[i]) require_certain(exempt[i]);
    if (raised_lost + exempt_lost != 0) begin
      fail($sformatf(
           "%0d frames admitted in tail-drop mode were cut after a RESERVE write, first %s",
           raised_lost + exempt_lost,
           first_lost
           ));
    end
    if (drop_sum == 0) fail("no copy was dropped, so the pool never reached its limit");
    report_model();
    pass();
  endtask

  // REPEATED RESERVE WRITES UNDER TAIL DROP
  localparam int REPEAT_DELAY = 200;  // about six cells of each charged frame
  localparam int REPEAT_GAP = 20;
  localparam int REPEAT_WRITES = 5;  // cut, raise, cut, raise, cut

  // Shared free for the probe. It lies above one shortfall plus the model's free-cell and tail
  // margins, so the model admits the probe for certain, and below the sum of the three cuts'
  // shortfalls.
  function automatic int probe_shared_free(int charged_count);
    return 35 * charged_count + 5 * NUM_PORTS + 104;
  endfunction

  // Shared free moved by the reserve of an idle queue, without the exact check, because the
  // charged frames keep writing cells from the shared pool
  task automatic move_shared_free(int idle_queue, int target);
    int value;
    read_shared_free(value);
    if (reserve_now[idle_queue] + value - target < 0) begin
      fail($sformatf("testbench: the idle reserve of %0d cannot lift shared free from %0d to %0d",
                     reserve_now[idle_queue], value, target));
    end
    config_write(REG_RESERVE + 4 * idle_queue, reserve_now[idle_queue] + value - target);
  endtask

  task automatic test_reserve_cut_repeat();
    int idle = queue_of(NUM_PORTS - 1, 0);
    int charged_queue = queue_of(NUM_PORTS - 2, 1);
    int charged_count = NUM_PORTS / 2;
    int charged_reserve = MAX_FRAME_CELLS * charged_count + 64;
    int value;
    mlw_frame charged[$];
    mlw_frame probe_inside;
    mlw_frame probe_after;
    int charged_lost = 0;
    longint last_write;
    start_paused_tail_drop(400_000);

    // Pool at its tail-drop limit, with enough of it in the idle reserve to set the probe's shared
    // free later, and maximum frames charged to one queue's reserve
    config_write(REG_RESERVE + 4 * charged_queue, charged_reserve);
    fill_pool(CUT_SHARED_FREE + probe_shared_free(charged_count));
    set_shared_free(idle, CUT_SHARED_FREE);
    traffic.paced = 1'b1;
    for (int s = 0; s < charged_count; s++) begin
      charged.push_back(traffic.make_frame(s, FRAME_MAX_BYTES, 1, 1 << (NUM_PORTS - 2)));
      traffic.add_directed(charged[s]);
    end
    repeat (REPEAT_DELAY) @(posedge clk);

    // Cut and raise the charged queue's reserve while its frames are in flight
    for (int i = 0; i < REPEAT_WRITES; i++) begin
      config_write(REG_RESERVE + 4 * charged_queue, (i % 2 == 0) ? 0 : charged_reserve);
      last_write = cycle;
      if (i < REPEAT_WRITES - 1) repeat (REPEAT_GAP) @(posedge clk);
    end

    // A maximum frame on another queue while the charged frames are still arriving
    move_shared_free(idle, probe_shared_free(charged_count));
    read_shared_free(value);
    probe_inside = traffic.make_frame(charged_count, FRAME_MAX_BYTES, 2, 1 << (charged_count + 1));
    traffic.add_directed(probe_inside);
    figure("shared free at the probe", $sformatf(
           "%0d, %0d RESERVE writes to queue %0d ending in cycle %0d", value, REPEAT_WRITES,
           charged_queue, last_write));

    // Another once every frame in flight at the writes has ended
    wait_ingress_idle();
    probe_after = traffic.make_frame(charged_count + 1, FRAME_MAX_BYTES, 2, 1 << (charged_count + 2));
    traffic.add_directed(probe_after);
    wait_ingress_idle();
    config_write(REG_RESERVE + 4 * idle, 0);
    drain();
    check_statistics();

    foreach (charged[i]) if (charged[i].delivered == 0) charged_lost++;
    figure("charged frames cut, probes sent in flight and after", $sformatf(
           "%0d of %0d, %0d and %0d", charged_lost, charged.size(), probe_inside.delivered != 0,
           probe_after.delivered != 0));
    run_model();
    foreach (charged[i]) require_certain(charged[i]);
    require_certain(probe_inside);
    require_certain(probe_after);
    if (charged_lost != 0) begin
      fail($sformatf("%0d of %0d frames charged to queue %0d were cut by the RESERVE writes",
                     charged_lost, charged.size(), charged_queue));
    end
    if (probe_inside.delivered == 0) begin
      fail($sformatf("%s was refused after the repeated RESERVE writes", frame_name(probe_inside)));
    end
    if (probe_after.delivered == 0) begin
      fail($sformatf("%s was refused after the frames in flight had ended", frame_name(probe_after)));
    end
    report_model();
    pass();
  endtask

  // STALE SHORTFALL AFTER A RESERVE CUT
  localparam int STALE_OTHER_DELAY = 150;  // the exempt frames end this long before the others
  localparam int STALE_CUT_DELAY = 60;  // about one cell of each other frame
  localparam int STALE_ROOM_SPARE = 40;  // reserve above the exempt frames' maximum cells
  localparam int STALE_SLACK = 16;

  // Shared free before any frame starts. It covers the other frames with the model's free-cell
  // and tail margins, and the probe after the exempt frames have ended by more, but not the probe
  // with the cut's shortfall still in place.
  function automatic int stale_shared_free(int other_count);
    return MAX_FRAME_CELLS * other_count + 2 * MAX_FRAME_CELLS + 5 * NUM_PORTS + 8 + STALE_SLACK;
  endfunction

  task automatic test_reserve_cut_stale();
    int idle = queue_of(NUM_PORTS - 1, 0);
    int exempt_queue = queue_of(NUM_PORTS - 2, 1);
    int exempt_count = 3 * NUM_PORTS / 4;
    int other_count = NUM_PORTS / 8;
    int probe_source = exempt_count + other_count;
    int value;
    bit others_busy;
    mlw_frame exempt[$];
    mlw_frame others[$];
    mlw_frame probe;
    int lost = 0;
    longint cut_cycle;
    longint probe_cycle;
    start_paused_tail_drop(400_000);

    // Exempt maximum frames on one reserve, then maximum frames on other queues
    config_write(REG_RESERVE + 4 * exempt_queue, MAX_FRAME_CELLS * exempt_count + STALE_ROOM_SPARE);
    set_shared_free(idle, stale_shared_free(other_count));
    traffic.paced = 1'b1;
    for (int s = 0; s < exempt_count; s++) begin
      exempt.push_back(traffic.make_frame(s, FRAME_MAX_BYTES, 1, 1 << (NUM_PORTS - 2)));
      traffic.add_directed(exempt[s]);
    end
    repeat (STALE_OTHER_DELAY) @(posedge clk);
    for (int s = exempt_count; s < probe_source; s++) begin
      others.push_back(traffic.make_frame(s, FRAME_MAX_BYTES, 2, 1 << ((s + 1) % NUM_PORTS)));
      traffic.add_directed(others[$]);
    end

    // Cut the reserve with every frame in flight
    repeat (STALE_CUT_DELAY) @(posedge clk);
    cut_cycle = cycle;
    config_write(REG_RESERVE + 4 * exempt_queue, 0);

    // A maximum frame once the exempt frames have ended and while the others still arrive
    do begin
      @(posedge clk);
      value = 0;
      for (int s = 0; s < exempt_count; s++) begin
        if (!ingress_idle[s] || traffic.directed[s].items.size() != 0) value++;
      end
    end while (value != 0);
    probe_cycle = cycle;
    probe = traffic.make_frame(probe_source, FRAME_MAX_BYTES, 2, 1 << ((probe_source + 1) % NUM_PORTS));
    traffic.add_directed(probe);
    repeat (2 * MAX_FRAME_CELLS) @(posedge clk);
    others_busy = 1'b0;
    for (int s = exempt_count; s < probe_source; s++) if (!ingress_idle[s]) others_busy = 1'b1;
    if (!others_busy) fail("testbench: the other frames ended before the probe's first cell");
    read_shared_free(value);
    figure("exempt and other frames, cut, probe", $sformatf(
           "%0d and %0d, cut of queue %0d in cycle %0d, probe offered in cycle %0d at shared free %0d",
           exempt_count, other_count, exempt_queue, cut_cycle, probe_cycle, value));
    wait_ingress_idle();
    config_write(REG_RESERVE + 4 * idle, 0);
    drain();
    check_statistics();

    foreach (exempt[i]) if (exempt[i].delivered == 0) lost++;
    foreach (others[i]) if (others[i].delivered == 0) lost++;
    figure("frames in flight at the cut lost, probe sent", $sformatf(
           "%0d of %0d, %0d", lost, exempt.size() + others.size(), probe.delivered != 0));
    run_model();
    foreach (exempt[i]) require_certain(exempt[i]);
    foreach (others[i]) require_certain(others[i]);
    require_certain(probe);
    if (lost != 0) fail($sformatf("%0d frames in flight at the RESERVE cut were cut", lost));
    if (probe.delivered == 0) begin
      fail($sformatf("%s was refused after the exempt frames on queue %0d had ended", frame_name(probe),
                     exempt_queue));
    end
    report_model();
    pass();
  endtask

  // RESERVE CUTS WITH HELD ABOVE FREE
  localparam int HELD_ROUNDS = 6;
  localparam int HELD_ROOM_SPARE = 40;  // above the model's reserve-room margin
  localparam int HELD_START_GAP = 20;
  localparam int HELD_CUT_SPREAD = 300;

  // A paced MAC keeps receiving from its wire during a hold, and its 16-beat FIFO lasts about 65
  // cycles, so paced holds stay shorter than that.
  localparam int HELD_PACED_HOLD = 50;

  int beats_in_frame[NUM_PORTS];

  initial foreach (beats_in_frame[p]) beats_in_frame[p] = 0;

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (in_reset) beats_in_frame[p] = 0;
      else if (s_axis_tvalid[p] && s_axis_tready[p])
        beats_in_frame[p] = s_axis_tlast[p] ? 0 : beats_in_frame[p] + 1;
    end
  end

  // Maximum frames into the paused ports until FREE_CELLS is a little above a target
  task automatic fill_above(int target);
    int free_cells;
    read_register(REG_FREE_CELLS, free_cells);
    traffic.paced = 1'b0;
    for (int i = 0; i < (free_cells - target) / MAX_FRAME_CELLS; i++)
      fill(i % NUM_PORTS, 1, FRAME_MAX_BYTES, 0, (i + 1) % NUM_PORTS);
    wait_ingress_idle();
    repeat (50) @(posedge clk);
  endtask

  // The port stops after some beats and goes on a number of cycles later
  task automatic hold_for(int port, int beats, int cycles);
    arm_hold(port, beats);
    fork
      begin
        while (!ingress_hold[port]) @(posedge clk);
        repeat (cycles) @(posedge clk);
        hold_release[port] = 1'b1;
      end
    join_none
  endtask

  // The idle reserve takes held above free by a margin
  task automatic raise_held(int idle_queue, int margin);
    int value;
    read_shared_free(value);
    config_write(REG_RESERVE + 4 * idle_queue, reserve_now[idle_queue] + value + margin);
  endtask

  // Cells that a frame in flight has taken at its port, and all of them once it has ended
  function automatic int cells_taken(mlw_frame f);
    if (f.received) return cell_count(f.length);
    return (beats_in_frame[f.port] + 7) / 8;
  endfunction

  task automatic test_reserve_cut_held();
    int idle = queue_of(NUM_PORTS - 1, NUM_CLASSES - 2);
    int reached = 0;
    int writes = 0;
    int exempt_total = 0;
    int lost = 0;
    string first_lost;
    string first_drop = "";
    start_paused_tail_drop(3_000_000);

    for (int round = 0; round < HELD_ROUNDS; round++) begin
      int exempt_count = rng.range(NUM_PORTS / 4, NUM_PORTS / 2);
      int charge_count = rng.range(1, 3);
      int base = rng.range(0, NUM_PORTS - 1);
      bit raise_in_flight = rng.chance(50);
      bit paced = rng.chance(50);
      int charge_queue[$];
      int charge_reserve[$];
      int charge_frames[$];
      int drops_before[$];
      int order[$];
      mlw_frame exempt[$];
      int exempt_charge[$];
      int reserve_total = 0;
      int margin;
      int waited;
      bit starting;

      // Charge queues of classes 1 to 5, each with room for its frames
      while (charge_queue.size() < charge_count) begin
        int q = queue_of(rng.range(0, NUM_PORTS - 1), rng.range(1, 5));
        bit taken = 1'b0;
        foreach (charge_queue[k]) if (charge_queue[k] == q) taken = 1'b1;
        if (taken) continue;
        charge_queue.push_back(q);
        charge_frames.push_back(0);
      end
      for (int i = 0; i < exempt_count; i++) begin
        int k = (i < charge_count) ? i : rng.range(0, charge_count - 1);
        exempt_charge.push_back(k);
        charge_frames[k]++;
      end

      // Pool
      foreach (charge_queue[k]) begin
        charge_reserve.push_back(MAX_FRAME_CELLS * charge_frames[k] +
                                 rng.range(HELD_ROOM_SPARE, HELD_ROOM_SPARE + 32));
        reserve_total += charge_reserve[k];
      end
      fill_above(PROTECTED_RESERVE * NUM_PORTS + reserve_total + rng.range(200, 600));
      foreach (charge_queue[k]) begin
        int value;
        read_register(REG_DROP_COUNT + 4 * charge_queue[k], value);
        drops_before.push_back(value);
        config_write(REG_RESERVE + 4 * charge_queue[k], charge_reserve[k]);
      end
      margin = reserve_total + rng.range(8, 200);
      repeat (4) @(posedge clk);
      if (raise_in_flight) set_shared_free(idle, rng.range(0, 160));
      else raise_held(idle, margin);

      // Exempt frames and tail-drop traffic from the other sources
      traffic.paced = paced;
      for (int s = 0; s < NUM_PORTS - exempt_count; s++) begin
        int source = (base + exempt_count + s) % NUM_PORTS;
        for (int i = rng.range(1, 3); i > 0; i--) begin
          traffic.add_directed(traffic.make_frame(source, rng.range(64, FRAME_MAX_BYTES), 0,
                                                  1 << rng.range(0, NUM_PORTS - 1)));
        end
      end
      for (int i = 0; i < exempt_count; i++) begin
        int source = (base + i) % NUM_PORTS;
        int q = charge_queue[exempt_charge[i]];
        mlw_frame f = traffic.make_frame(source, rng.range(1100, FRAME_MAX_BYTES), q % NUM_CLASSES,
                                         1 << (q / NUM_CLASSES));
        if (paced && rng.chance(30)) hold_for(source, rng.range(8, 120), rng.range(20, HELD_PACED_HOLD));
        if (!paced && rng.chance(50)) hold_for(source, rng.range(8, 120), rng.range(60, 240));
        exempt.push_back(f);
        traffic.add_directed(f);
        repeat (rng.range(0, HELD_START_GAP)) @(posedge clk);
      end
      if (raise_in_flight) begin
        repeat (rng.range(40, 200)) @(posedge clk);
        raise_held(idle, margin);
      end

      // Every exempt frame past its first cell before the first cut
      waited = 0;
      do begin
        @(posedge clk);
        starting = 1'b0;
        foreach (exempt[i]) begin
          if (!exempt[i].received && beats_in_frame[exempt[i].port] < 8) starting = 1'b1;
        end
        if (++waited > 5000) fail("testbench: the exempt frames did not start");
      end while (starting);
      repeat (30) @(posedge clk);

      // Cut each charge queue's reserve to about the cells it has charged
      for (int k = 0; k < charge_count; k++) order.push_back(k);
      for (int k = charge_count - 1; k > 0; k--) begin
        int j = rng.range(0, k);
        int swap = order[k];
        order[k] = order[j];
        order[j] = swap;
      end
      foreach (order[j]) begin
        int k = order[j];
        int q = charge_queue[k];
        int charged = 0;
        int remaining = 0;
        int value;
        int free_before, held_before, free_after, held_after;
        longint write_cycle;
        repeat (rng.range(0, paced ? HELD_CUT_SPREAD : HELD_CUT_SPREAD / 3)) @(posedge clk);
        read_register(REG_FREE_CELLS, free_before);
        read_register(REG_HELD_CELLS, held_before);
        foreach (exempt[i]) begin
          if (exempt_charge[i] != k) continue;
          charged += cells_taken(exempt[i]);
          if (!exempt[i].received) remaining += cell_count(exempt[i].length) - cells_taken(exempt[i]);
        end
        value = rng.chance(40) ? 0 : rng.range(0, charged + 4);
        if (rng.chance(30)) begin
          config_write(REG_RESERVE + 4 * q, value);
          repeat (REPEAT_GAP) @(posedge clk);
          config_write(REG_RESERVE + 4 * q, charge_reserve[k]);
          repeat (REPEAT_GAP) @(posedge clk);
        end
        config_write(REG_RESERVE + 4 * q, value);
        write_cycle = cycle;
        writes++;
        repeat (4) @(posedge clk);
        read_register(REG_FREE_CELLS, free_after);
        read_register(REG_HELD_CELLS, held_after);
        if (held_after > free_after && value < charged + remaining - 1 && remaining > 1) reached++;
        $display(
            "round %0d: RESERVE[%0d] %0d to %0d in cycle %0d, about %0d cells charged and %0d to come, FREE_CELLS %0d HELD_CELLS %0d before, %0d and %0d after",
            round, q, charge_reserve[k], value, write_cycle, charged, remaining, free_before,
            held_before, free_after, held_after);
      end

      // Nothing charged to a cut queue dropped, and every exempt frame sent
      wait_ingress_idle();
      foreach (charge_queue[k]) begin
        int value;
        read_register(REG_DROP_COUNT + 4 * charge_queue[k], value);
        if (value != drops_before[k] && first_drop == "") begin
          first_drop = $sformatf("round %0d, DROP_COUNT[%0d] from %0d to %0d", round,
                                 charge_queue[k], drops_before[k], value);
        end
        config_write(REG_RESERVE + 4 * charge_queue[k], 0);
      end
      config_write(REG_RESERVE + 4 * idle, 0);
      drain();
      pause_directed <= '1;
      foreach (exempt[i]) begin
        exempt_total++;
        if (exempt[i].delivered == exempt[i].dest) continue;
        if (lost++ == 0) begin
          first_lost = $sformatf("round %0d, %s charged to queue %0d", round, frame_name(exempt[i]),
                                 charge_queue[exempt_charge[i]]);
        end
      end
    end

    check_statistics();
    figure("exempt frames cut, RESERVE cuts with held above free and cells to come", $sformatf(
           "%0d of %0d, %0d of %0d", lost, exempt_total, reached, writes));
    if (lost != 0) begin
      fail($sformatf("%0d of %0d exempt frames were cut after a RESERVE cut, first %s", lost,
                     exempt_total, first_lost));
    end
    if (first_drop != "") fail($sformatf("a cut queue counted a drop, %s", first_drop));
    if (reached == 0) fail("testbench: no RESERVE cut left held above free with cells to come");
    check_model();
    pass();
  endtask

  // The model must find a group frame admitted at its first cell outside every margin
  function automatic void require_certain(mlw_frame f);
    if (!model.frame_table.exists(f.key) || !model.frame_table[f.key].certain ||
        model.frame_table[f.key].copy_mask == 0) begin
      fail($sformatf("testbench: %s was not admitted for certain in the model", frame_name(f)));
    end
  endfunction

  // No egress port busy for long enough that a dequeued frame would have started
  task automatic wait_egress_quiet();
    int quiet = 0;
    int waited = 0;
    while (quiet < 100) begin
      bit busy;
      @(posedge clk);
      busy = |m_axis_tvalid;
      foreach (scoreboard.sending[p]) if (scoreboard.sending[p]) busy = 1'b1;
      quiet = busy ? 0 : quiet + 1;
      if (++waited > 20_000) fail("testbench: the egress ports did not go quiet");
    end
  endtask

  // TAIL DROP, RESERVE RAISE OVER A FRAME WITH ONE CELL WRITTEN
  localparam int HOLD_ROUNDS = 8;
  localparam int HOLD_WRITE_DELAY = 43;  // from the start of the hold to the RESERVE write
  localparam int HOLD_CYCLES = 121;

  task automatic test_first_cell_raise();
    int source = 1;
    int dest = NUM_PORTS - 1;
    int frame_queue = queue_of(dest, 0);
    int idle = queue_of(NUM_PORTS - 2, 1);
    int raised_queue = queue_of(0, 2);
    int hold_beats[HOLD_ROUNDS] = '{8, 8, 12, 8, 16, 64, 128, 248};
    int raises[HOLD_ROUNDS] = '{40, 100, 64, 200, 40, 100, 200, 200};
    int cut_rounds = 0;
    string first_cut;
    mlw_frame frames[$];
    start_paused_tail_drop(400_000);
    traffic.paced = 1'b0;

    // The egress port is released only after FREE_CELLS has been read with the frame stored
    pause_directed <= NUM_PORTS'(1) << dest;

    for (int round = 0; round < HOLD_ROUNDS; round++) begin
      mlw_frame f;
      int drops_before;
      int drops_after;
      int free_in_hold;
      int shared_after_raise;
      int free_stored;
      int waited;
      longint hold_start;
      longint write_cycle;
      bit cut;
      string note;

      // Shared free of two maximum frames
      set_shared_free(idle, 2 * MAX_FRAME_CELLS);
      read_register(REG_DROP_COUNT + 4 * frame_queue, drops_before);

      // A maximum frame stops after the round's beats, and a raise lands in the hold
      arm_hold(source, hold_beats[round]);
      f = traffic.make_frame(source, FRAME_MAX_BYTES, 0, 1 << dest);
      traffic.add_directed(f);
      frames.push_back(f);
      waited = 0;
      while (!ingress_hold[source]) begin
        @(posedge clk);
        if (++waited > 2000) fail("testbench: the ingress hold did not start");
      end
      hold_start = cycle;
      repeat (HOLD_WRITE_DELAY - 6) @(posedge clk);
      read_register(REG_FREE_CELLS, free_in_hold);
      while (cycle < hold_start + HOLD_WRITE_DELAY) @(posedge clk);
      config_write(REG_RESERVE + 4 * raised_queue, raises[round]);
      write_cycle = cycle;
      repeat (4) @(posedge clk);
      read_shared_free(shared_after_raise);
      while (cycle < hold_start + HOLD_CYCLES) @(posedge clk);
      hold_release[source] = 1'b1;

      // Every later cell finds free above held less the raise
      wait_ingress_idle();
      repeat (50) @(posedge clk);
      read_register(REG_FREE_CELLS, free_stored);
      read_register(REG_DROP_COUNT + 4 * frame_queue, drops_after);
      cut = free_stored != NUM_CELLS - MAX_FRAME_CELLS || drops_after != drops_before;
      note = cut ? ", frame cut" : "";
      $display(
          "round %0d: hold after %0d beats from cycle %0d, FREE_CELLS %0d in the hold, RESERVE[%0d] raised by %0d in cycle %0d, shared free %0d after it, FREE_CELLS %0d at the end, DROP_COUNT[%0d] +%0d%s",
          round, hold_beats[round], hold_start, free_in_hold, raised_queue, raises[round],
          write_cycle, shared_after_raise, free_stored, frame_queue, drops_after - drops_before,
          note);
      if (cut && cut_rounds++ == 0) begin
        first_cut = $sformatf(
            "round %0d, %s held after %0d beats from cycle %0d with RESERVE[%0d] raised from 0 to %0d in cycle %0d: expected all %0d cells written (FREE_CELLS %0d) and DROP_COUNT[%0d] unchanged, seen FREE_CELLS %0d and DROP_COUNT +%0d",
            round, frame_name(f), hold_beats[round], hold_start, raised_queue, raises[round],
            write_cycle, MAX_FRAME_CELLS, NUM_CELLS - MAX_FRAME_CELLS, frame_queue, free_stored,
            drops_after - drops_before);
      end

      // Send the frame and take the raise back
      pause_directed[dest] <= 1'b0;
      wait_queue_frames(frame_queue, 0, 2000, "the frame leaving its queue");
      wait_egress_quiet();
      pause_directed[dest] <= 1'b1;
      config_write(REG_RESERVE + 4 * raised_queue, 0);
      repeat (4) @(posedge clk);
    end

    config_write(REG_RESERVE + 4 * idle, 0);
    drain();
    check_statistics();
    figure("rounds with the frame cut after the RESERVE raise", $sformatf(
           "%0d of %0d", cut_rounds, HOLD_ROUNDS));
    if (cut_rounds != 0) begin
      fail($sformatf("%0d of %0d rounds cut a frame admitted in tail-drop mode, first %s",
                     cut_rounds, HOLD_ROUNDS, first_cut));
    end
    foreach (frames[i]) begin
      if (frames[i].delivered != (1 << dest)) begin
        fail($sformatf("%s did not leave port %0d", frame_name(frames[i]), dest));
      end
    end
    check_model();
    pass();
  endtask

  // TAIL DROP, RESERVE CUT UNDER AN EXEMPT FRAME WITH FREE BELOW HELD
  localparam int CUT_HOLD_BEATS = 24;  // three cells
  localparam int CUT_HOLD_CYCLES = 120;
  localparam int CUT_WRITE_DELAY = 100;  // from the start of the hold to the RESERVE write
  localparam int OVERSIZED_RESERVE = 4000;  // leaves held above free
  localparam int EXEMPT_RESERVE = 64;

  task automatic test_exempt_reserve_cut();
    int source = 1;
    int dest = 2;
    int frame_queue = queue_of(dest, 0);
    int oversized_queue = queue_of(NUM_PORTS - 1, 1);
    int held_expected = PROTECTED_RESERVE * NUM_PORTS + OVERSIZED_RESERVE + EXEMPT_RESERVE - 3;
    int cut_value;
    int drops_before;
    int drops_after;
    int free_in_hold;
    int held_in_hold;
    int free_stored;
    int waited;
    longint hold_start;
    longint write_cycle;
    bit cut;
    mlw_frame f;
    if (!$value$plusargs("CUT_RESERVE=%d", cut_value)) cut_value = 0;
    start_paused_tail_drop(200_000);
    traffic.paced = 1'b0;

    // Held above free, and room for one exempt frame on the frame's queue
    config_write(REG_RESERVE + 4 * oversized_queue, OVERSIZED_RESERVE);
    config_write(REG_RESERVE + 4 * frame_queue, EXEMPT_RESERVE);
    read_register(REG_DROP_COUNT + 4 * frame_queue, drops_before);

    // A maximum frame stops after three charged cells
    arm_hold(source, CUT_HOLD_BEATS);
    f = traffic.make_frame(source, FRAME_MAX_BYTES, 0, 1 << dest);
    traffic.add_directed(f);
    waited = 0;
    while (!ingress_hold[source]) begin
      @(posedge clk);
      if (++waited > 2000) fail("testbench: the ingress hold did not start");
    end
    hold_start = cycle;
    repeat (20) @(posedge clk);
    read_register(REG_FREE_CELLS, free_in_hold);
    read_register(REG_HELD_CELLS, held_in_hold);
    if (free_in_hold != NUM_CELLS - 3 || held_in_hold != held_expected) begin
      fail($sformatf(
           "testbench: FREE_CELLS %0d and HELD_CELLS %0d in the hold, expected %0d and %0d",
           free_in_hold,
           held_in_hold,
           NUM_CELLS - 3,
           held_expected
           ));
    end

    // Cut late in the hold, more than the model's order margin after the first cell, so the model
    // decides that cell without the write in view
    while (cycle < hold_start + CUT_WRITE_DELAY) @(posedge clk);
    config_write(REG_RESERVE + 4 * frame_queue, cut_value);
    write_cycle = cycle;
    while (cycle < hold_start + CUT_HOLD_CYCLES) @(posedge clk);
    hold_release[source] = 1'b1;

    // Every cell written and nothing counted as a drop
    wait_ingress_idle();
    repeat (50) @(posedge clk);
    read_register(REG_FREE_CELLS, free_stored);
    read_register(REG_DROP_COUNT + 4 * frame_queue, drops_after);
    cut = free_stored != NUM_CELLS - MAX_FRAME_CELLS || drops_after != drops_before;
    figure("exempt frame at the RESERVE cut", $sformatf(
           "RESERVE[%0d] from %0d to %0d in cycle %0d with FREE_CELLS %0d and HELD_CELLS %0d, FREE_CELLS %0d after the frame, DROP_COUNT +%0d",
           frame_queue, EXEMPT_RESERVE, cut_value, write_cycle, free_in_hold, held_in_hold,
           free_stored, drops_after - drops_before));

    // The frame leaves once its port is released
    pause_directed[dest] <= 1'b0;
    wait_queue_frames(frame_queue, 0, 2000, "the frame leaving its queue");
    wait_egress_quiet();
    if (cut || f.delivered != (1 << dest)) begin
      fail($sformatf(
           "%s held after %0d beats from cycle %0d with RESERVE[%0d] cut from %0d to %0d in cycle %0d: expected all %0d cells written (FREE_CELLS %0d), DROP_COUNT[%0d] unchanged and the frame sent on port %0d, seen FREE_CELLS %0d, DROP_COUNT +%0d and the frame %s",
           frame_name(f), CUT_HOLD_BEATS, hold_start, frame_queue, EXEMPT_RESERVE, cut_value,
           write_cycle, MAX_FRAME_CELLS, NUM_CELLS - MAX_FRAME_CELLS, frame_queue, dest,
           free_stored, drops_after - drops_before, (f.delivered != 0) ? "sent" : "not sent"));
    end

    config_write(REG_RESERVE + 4 * oversized_queue, 0);
    drain();
    check_statistics();
    check_model();
    pass();
  endtask

  // EXEMPT FRAMES, OWED RESERVE AND RAISES UNDER TAIL DROP
  localparam int STEP_GAP = 40;  // past every cell decision of the step before
  localparam int BULK_SPARE = 400;  // left for the frames sent one at a time
  localparam int OWED_RESERVE = 40;
  localparam int LOW_FREE = 120;  // free cells of owed_room
  localparam int INTERLUDE_FREE = 83;  // free cells of pushout_interlude
  localparam int RAISE_SHARED_FREE = 32;  // shared free of lowered_raise
  localparam int RAISE_HOLD_CELLS = 22;

  string case_findings[$];

  function automatic void note_finding(string text);
    $display("finding: %s", text);
    case_findings.push_back(text);
  endfunction

  task automatic zero_protected_reserves();
    for (int p = 0; p < NUM_PORTS; p++) config_write(REG_RESERVE + 4 * queue_of(p, NUM_CLASSES - 1), 0);
  endtask

  // Maximum frames from half the sources, then frames one at a time until FREE_CELLS reads the
  // target. Held must be zero, so that no frame is refused on the way.
  task automatic fill_free(int target, int class_id);
    int free_cells;
    int value;
    int frames;
    int source = NUM_PORTS - 1;
    traffic.paced = 1'b0;
    read_register(REG_FREE_CELLS, free_cells);
    frames = (free_cells - target - BULK_SPARE) / MAX_FRAME_CELLS;
    for (int i = 0; i < frames; i++) begin
      fill(NUM_PORTS / 2 + i % (NUM_PORTS / 2), 1, FRAME_MAX_BYTES, class_id, i % NUM_PORTS);
    end
    wait_ingress_idle();
    repeat (50) @(posedge clk);
    read_register(REG_FREE_CELLS, free_cells);
    while (free_cells > target) begin
      int cells = (free_cells - target > MAX_FRAME_CELLS) ? MAX_FRAME_CELLS : free_cells - target;
      fill(source, 1, cells * FRAME_CELL_BYTES, class_id, source);
      wait_ingress_idle();
      repeat (30) @(posedge clk);
      read_register(REG_FREE_CELLS, value);
      if (value != free_cells - cells) begin
        fail($sformatf("testbench: FREE_CELLS %0d after a %0d-cell fill frame at %0d", value, cells,
                       free_cells));
      end
      free_cells = value;
    end
  endtask

  task automatic wait_received(mlw_frame f);
    int waited = 0;
    while (!f.received) begin
      @(posedge clk);
      if (++waited > 5000) fail($sformatf("testbench: %s did not reach its tlast", frame_name(f)));
    end
    repeat (STEP_GAP) @(posedge clk);
  endtask

  // A maximum class 0 frame whose source stops after a number of cells
  task automatic start_held(output mlw_frame f, input int port, input int dest, input int cells);
    int waited = 0;
    arm_hold(port, 8 * cells);
    f = traffic.make_frame(port, FRAME_MAX_BYTES, 0, 1 << dest);
    traffic.add_directed(f);
    while (!ingress_hold[port]) begin
      @(posedge clk);
      if (++waited > 2000) fail("testbench: the ingress hold did not start");
    end
    repeat (STEP_GAP) @(posedge clk);
  endtask

  task automatic finish_held(mlw_frame f);
    hold_release[f.port] = 1'b1;
    wait_received(f);
  endtask

  task automatic send_whole(output mlw_frame f, input int port, input int dest);
    f = traffic.make_frame(port, FRAME_MAX_BYTES, 0, 1 << dest);
    traffic.add_directed(f);
    wait_received(f);
  endtask

  // FREE_CELLS and HELD_CELLS against the values the rules give, -1 for either not checked
  task automatic expect_pool(string step, int free_expected, int held_expected);
    int free_cells;
    int held_cells;
    read_register(REG_FREE_CELLS, free_cells);
    read_register(REG_HELD_CELLS, held_cells);
    $display("cycle %0d, %s: FREE_CELLS %0d, HELD_CELLS %0d", cycle, step, free_cells, held_cells);
    if ((free_expected >= 0 && free_cells != free_expected) ||
        (held_expected >= 0 && held_cells != held_expected)) begin
      note_finding($sformatf("%s: FREE_CELLS %0d and HELD_CELLS %0d, expected %s and %s", step,
                             free_cells, held_cells,
                             (free_expected >= 0) ? $sformatf("%0d", free_expected) : "any",
                             (held_expected >= 0) ? $sformatf("%0d", held_expected) : "any"));
    end
  endtask

  task automatic read_drops(input int q, output int value);
    read_register(REG_DROP_COUNT + 4 * q, value);
  endtask

  // Every frame the rules keep must leave whole, with its queue's DROP_COUNT unchanged
  task automatic expect_whole(mlw_frame f, int drops_before);
    int q = queue_of($clog2(f.dest), f.class_id);
    int drops_after;
    read_drops(q, drops_after);
    if (f.delivered != f.dest || drops_after != drops_before) begin
      note_finding($sformatf("%s: expected whole, seen %s and DROP_COUNT[%0d] +%0d", frame_name(f),
                             (f.delivered != 0) ? "sent" : "not sent", q, drops_after - drops_before));
    end
  endtask

  task automatic expect_refused(mlw_frame f, int drops_before);
    int q = queue_of($clog2(f.dest), f.class_id);
    int drops_after;
    read_drops(q, drops_after);
    if (drops_after != drops_before + 1) begin
      note_finding($sformatf("%s: expected refused at its first cell, DROP_COUNT[%0d] +%0d",
                             frame_name(f), q, drops_after - drops_before));
    end
  endtask

  task automatic close_case();
    if (case_findings.size() != 0) begin
      fail($sformatf("%0d findings, first: %s", case_findings.size(), case_findings[0]));
    end
    check_statistics();
    check_model();
    pass();
  endtask

  // A frame that is not exempt charges its charge queue only while the queue has room, so it
  // leaves the exempt frame's owed cells in held and the next frame is refused.
  task automatic test_owed_room();
    int far_queue = queue_of(6, 0);
    int near_queue = queue_of(2, 0);
    int refused_queue = queue_of(5, 0);
    int drops_far;
    int drops_near;
    int drops_refused;
    mlw_frame far_exempt;
    mlw_frame near_exempt;
    mlw_frame charged;
    mlw_frame refused;
    start_paused_tail_drop(400_000);
    zero_protected_reserves();
    fill_free(LOW_FREE, 1);
    config_write(REG_RESERVE + 4 * near_queue, OWED_RESERVE);
    config_write(REG_RESERVE + 4 * far_queue, OWED_RESERVE);
    repeat (STEP_GAP) @(posedge clk);
    expect_pool("configured", LOW_FREE, 2 * OWED_RESERVE);
    read_drops(far_queue, drops_far);
    read_drops(near_queue, drops_near);
    read_drops(refused_queue, drops_refused);

    // Two exempt frames stop after one and three cells
    start_held(far_exempt, 0, 6, 1);
    start_held(near_exempt, 1, 2, 3);
    expect_pool("exempt frames held", LOW_FREE - 4, 2 * OWED_RESERVE - 4);

    // Room 8 on the near queue, so 8 charged cells and 24 from shared free
    send_whole(charged, 3, 2);
    expect_pool("frame within reserve sent", LOW_FREE - 36, 2 * OWED_RESERVE - 12);

    // Shared free 16 is below the 32 that a new frame needs
    send_whole(refused, 4, 5);
    expect_pool("frame refused", LOW_FREE - 36, -1);
    expect_refused(refused, drops_refused);

    // The exempt frames finish on the cells owed to them
    finish_held(near_exempt);
    finish_held(far_exempt);
    expect_pool("exempt frames ended", LOW_FREE - 3 * MAX_FRAME_CELLS, OWED_RESERVE - MAX_FRAME_CELLS);
    drain();
    expect_whole(far_exempt, drops_far);
    expect_whole(near_exempt, drops_near);
    expect_whole(charged, drops_near);
    figure("owed_room frames whole, refused frame", $sformatf(
           "%0d of 3, %s", int'(far_exempt.delivered != 0) + int'(near_exempt.delivered != 0) +
           int'(charged.delivered != 0), (refused.delivered != 0) ? "sent" : "refused"));
    close_case();
  endtask

  // A lowering after a raise takes back only the held change that the shortfall does not keep,
  // so a frame that relies on the raise still has its budget.
  task automatic test_lowered_raise();
    int large_queue = queue_of(NUM_PORTS - 1, 1);
    int raised_queue = queue_of(2, 0);
    int other_queue = queue_of(4, 0);
    int large_reserve = NUM_CELLS - RAISE_SHARED_FREE - PROTECTED_RESERVE * NUM_PORTS;
    int drops_raised;
    int drops_other;
    int free_cells;
    mlw_frame other;
    mlw_frame exempt;
    start_paused_tail_drop(200_000);
    traffic.paced = 1'b0;
    config_write(REG_RESERVE + 4 * large_queue, large_reserve);
    repeat (STEP_GAP) @(posedge clk);
    expect_pool("configured", NUM_CELLS, NUM_CELLS - RAISE_SHARED_FREE);
    read_drops(raised_queue, drops_raised);
    read_drops(other_queue, drops_other);

    // A frame on shared free stops 10 cells short
    start_held(other, 3, 4, RAISE_HOLD_CELLS);
    free_cells = NUM_CELLS - RAISE_HOLD_CELLS;
    expect_pool("frame on shared free held", free_cells, NUM_CELLS - RAISE_SHARED_FREE);

    // Raise, an exempt frame on it, and the lowering
    config_write(REG_RESERVE + 4 * raised_queue, OWED_RESERVE);
    repeat (STEP_GAP) @(posedge clk);
    expect_pool("raised", free_cells, NUM_CELLS - RAISE_SHARED_FREE + OWED_RESERVE);
    start_held(exempt, 1, 2, 3);
    free_cells -= 3;
    expect_pool("exempt frame held", free_cells, NUM_CELLS - RAISE_SHARED_FREE + OWED_RESERVE - 3);
    config_write(REG_RESERVE + 4 * raised_queue, 0);
    repeat (STEP_GAP) @(posedge clk);
    expect_pool("lowered", free_cells, NUM_CELLS - RAISE_SHARED_FREE);

    // The exempt frame's 29 cells come from free, the other frame's 10 from the raise
    finish_held(exempt);
    finish_held(other);
    expect_pool("both frames ended", NUM_CELLS - 2 * MAX_FRAME_CELLS, NUM_CELLS - RAISE_SHARED_FREE);
    drain();
    expect_whole(exempt, drops_raised);
    expect_whole(other, drops_other);
    figure("lowered_raise frames whole", $sformatf(
           "%0d of 2", int'(exempt.delivered != 0) + int'(other.delivered != 0)));
    close_case();
  endtask

  // Pushout enabled for a moment while an exempt frame is held. That frame is no longer a tail-drop
  // frame, so it loses the free rule, and while it is in flight a new frame that is not exempt
  // needs shared free for the rests of the exempt frames as well.
  task automatic test_pushout_interlude();
    int far_queue = queue_of(6, 0);
    int near_queue = queue_of(2, 0);
    int refused_queue = queue_of(5, 0);
    int drops_far;
    int drops_refused;
    mlw_frame near_exempt;
    mlw_frame far_exempt;
    mlw_frame refused;
    start_paused_tail_drop(400_000);
    zero_protected_reserves();

    // Protected-class frames keep key[Max] at zero, so no pushout can run
    fill_free(INTERLUDE_FREE, NUM_CLASSES - 1);
    config_write(REG_RESERVE + 4 * near_queue, OWED_RESERVE);
    config_write(REG_RESERVE + 4 * far_queue, OWED_RESERVE);
    repeat (STEP_GAP) @(posedge clk);
    expect_pool("configured", INTERLUDE_FREE, 2 * OWED_RESERVE);
    read_drops(far_queue, drops_far);
    read_drops(refused_queue, drops_refused);

    start_held(near_exempt, 1, 2, 3);
    expect_pool("exempt frame held", INTERLUDE_FREE - 3, 2 * OWED_RESERVE - 3);

    // The lowering in pushout mode leaves no shortfall and no raise
    config_write(REG_CONTROL, 1);
    config_write(REG_RESERVE + 4 * near_queue, 0);
    config_write(REG_CONTROL, 0);
    repeat (STEP_GAP) @(posedge clk);
    expect_pool("lowered in pushout mode", INTERLUDE_FREE - 3, OWED_RESERVE);

    // Shared free 40 is below 32 plus the exempt rests of 29 and 31
    start_held(far_exempt, 0, 6, 1);
    send_whole(refused, 4, 5);
    expect_pool("frame refused", INTERLUDE_FREE - 4, OWED_RESERVE - 1);
    expect_refused(refused, drops_refused);

    // The first frame may be cut, the second must finish
    finish_held(near_exempt);
    finish_held(far_exempt);
    expect_pool("exempt frames ended", -1, OWED_RESERVE - MAX_FRAME_CELLS);
    drain();
    expect_whole(far_exempt, drops_far);
    figure("pushout_interlude second exempt frame, refused frame, first exempt frame", $sformatf(
           "%s, %s, %s", (far_exempt.delivered != 0) ? "sent" : "cut",
           (refused.delivered != 0) ? "sent" : "refused", (near_exempt.delivered != 0) ? "sent" : "cut"));
    close_case();
  endtask

  // PUSHOUT OF THE LAST COPY OF A MULTICAST FRAME
  localparam int LAST_COPY_ROUNDS = 6;

  task automatic test_last_copy_promise();
    int source = 2;
    int arrival_source = 4;
    int arrival_port = 3;
    int victim = queue_of(1, 0);
    int copy_queue = queue_of(2, 0);
    int idle = queue_of(NUM_PORTS - 1, 0);
    int head_cells[LAST_COPY_ROUNDS];
    int arrival_cells[LAST_COPY_ROUNDS];
    int wrong_rounds = 0;
    string first_wrong;
    mlw_frame heads[$];
    mlw_frame behind[$];
    mlw_frame arrivals[$];
    watchdog_limit = 400_000;
    set_sinks(SINK_MAC);
    pause_directed <= '1;
    traffic.paced = 1'b0;
    traffic_enable <= 1'b1;

    // A 28-cell head with a 20-cell arrival, then heads of 20 to 31 cells with shorter arrivals
    head_cells[0] = 28;
    arrival_cells[0] = 20;
    for (int round = 1; round < LAST_COPY_ROUNDS; round++) begin
      head_cells[round] = rng.range(20, MAX_FRAME_CELLS - 1);
      arrival_cells[round] = rng.range(2, head_cells[round] - 1);
    end

    for (int round = 0; round < LAST_COPY_ROUNDS; round++) begin
      mlw_frame head;
      int value;
      int pushouts_before;
      int pushouts_after;
      int shared_after;
      int expected_shared;
      int waited;

      // A two-copy head and two maximum frames behind it, all from one source
      head = traffic.make_frame(source, 64 * head_cells[round], 0, (1 << 1) | (1 << 2));
      traffic.add_directed(head);
      heads.push_back(head);
      for (int i = 0; i < 2; i++) begin
        behind.push_back(traffic.make_frame(source, FRAME_MAX_BYTES, 0, 1 << 1));
        traffic.add_directed(behind[$]);
      end
      wait_ingress_idle();
      wait_queue_frames(victim, 3, 2000, "three frames in the victim queue");

      // Port 2 sends its copy and leaves the last one at the victim's head
      pause_directed[2] <= 1'b0;
      waited = 0;
      while (!head.delivered[2]) begin
        @(posedge clk);
        if (++waited > 4000) fail("testbench: port 2 did not send its copy");
      end
      repeat (2 * NUM_QUEUES) @(posedge clk);
      pause_directed[2] <= 1'b1;
      read_register(REG_MAX_QUEUE, value);
      if (queue_length[victim] != head_cells[round] + 2 * MAX_FRAME_CELLS ||
          queue_frames[copy_queue] != 0 || (value & 'h7F) != victim) begin
        fail($sformatf(
             "testbench: round %0d, victim holds %0d cells, port 2 queue %0d frames, MAX_QUEUE %08h",
             round, queue_length[victim], queue_frames[copy_queue], value));
      end

      // Shared free at H + 1, then an arrival that needs one pushout
      read_register(REG_PUSHOUT_COUNT + 4 * victim, pushouts_before);
      set_shared_free(idle, HEADROOM + 1);
      arrivals.push_back(traffic.make_frame(arrival_source, 64 * arrival_cells[round], 0,
                                            1 << arrival_port));
      traffic.add_directed(arrivals[$]);
      wait_ingress_idle();
      repeat (200) @(posedge clk);
      read_register(REG_PUSHOUT_COUNT + 4 * victim, pushouts_after);
      read_shared_free(shared_after);

      // Only the head goes, and its cells leave shared free above H
      expected_shared = HEADROOM + 1 - arrival_cells[round] + head_cells[round];
      $display(
          "round %0d: head %0d cells, arrival %0d cells, PUSHOUT_COUNT[%0d] +%0d, %0d cells left in the victim queue, shared free %0d (expected %0d)",
          round, head_cells[round], arrival_cells[round], victim, pushouts_after - pushouts_before,
          queue_length[victim], shared_after, expected_shared);
      if (pushouts_after - pushouts_before != 1 || queue_frames[victim] != 2 ||
          queue_length[victim] != 2 * MAX_FRAME_CELLS || shared_after != expected_shared) begin
        if (wrong_rounds == 0) begin
          first_wrong = $sformatf(
              "round %0d, last copy of the %0d-cell %s at the head of queue %0d with two %0d-cell frames behind it, shared free %0d, then %s: expected PUSHOUT_COUNT[%0d] +1 leaving %0d cells in the queue and shared free %0d, seen +%0d leaving %0d cells and shared free %0d",
              round, head_cells[round], frame_name(head), victim, MAX_FRAME_CELLS, HEADROOM + 1,
              frame_name(arrivals[$]), victim, 2 * MAX_FRAME_CELLS, expected_shared,
              pushouts_after - pushouts_before, queue_length[victim], shared_after);
        end
        wrong_rounds++;
      end

      // Empty the queues for the next round
      config_write(REG_RESERVE + 4 * idle, 0);
      pause_directed[1] <= 1'b0;
      pause_directed[arrival_port] <= 1'b0;
      wait_queue_frames(victim, 0, 8000, "an empty victim queue");
      wait_queue_frames(queue_of(arrival_port, 0), 0, 8000, "an empty arrival queue");
      wait_egress_quiet();
      pause_directed <= '1;
    end

    drain();
    check_statistics();
    figure("rounds with other than one pushout of the last copy", $sformatf(
           "%0d of %0d", wrong_rounds, LAST_COPY_ROUNDS));
    if (wrong_rounds != 0) begin
      fail($sformatf("%0d of %0d rounds wrong, first %s", wrong_rounds, LAST_COPY_ROUNDS,
                     first_wrong));
    end

    // The pushout took the head and nothing else
    foreach (heads[i]) begin
      if (heads[i].delivered != (1 << 2)) begin
        fail($sformatf("%s: copies sent to ports %0h, expected port 2 only", frame_name(heads[i]),
                       heads[i].delivered));
      end
    end
    foreach (behind[i]) begin
      if (behind[i].delivered != (1 << 1)) begin
        fail($sformatf("%s behind the pushed-out head was not sent", frame_name(behind[i])));
      end
    end
    foreach (arrivals[i]) begin
      if (arrivals[i].delivered != (1 << arrival_port))
        fail($sformatf("%s was not sent", frame_name(arrivals[i])));
    end
    check_model();
    pass();
  endtask

  // EVERY PORT TURNS OVER IN ONE CYCLE
  localparam int TURNOVER_LIMIT = 2000;

  longint turnover_end[NUM_PORTS];
  longint turnover_next[NUM_PORTS];
  longint turnover_key[NUM_PORTS];
  bit turnover_watch;

  initial turnover_watch = 1'b0;

  always @(posedge clk) begin
    if (turnover_watch) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (turnover_end[p] >= 0 && turnover_next[p] < 0 && m_axis_tvalid[p]) begin
          turnover_next[p] = cycle;
          turnover_key[p]  = frame_key(int'(m_axis_tdata[p][7:0]), int'(m_axis_tdata[p][63:32]));
        end
        if (turnover_end[p] < 0 && m_axis_tvalid[p] && m_axis_tready[p] && m_axis_tlast[p])
          turnover_end[p] = cycle;
      end
    end
  end

  function automatic bit turnover_done();
    foreach (turnover_next[p]) if (turnover_next[p] < 0) return 1'b0;
    return 1'b1;
  endfunction

  // Ready percentage of the plain sinks, changed between edges so that every port sees it at once
  task automatic set_ready(int percent);
    @(posedge clk);
    #1;
    setup.plain_ready_percent = percent;
  endtask

  task automatic wait_every_port_valid(string what);
    int waited = 0;
    while (m_axis_tvalid != '1) begin
      @(posedge clk);
      if (++waited > TURNOVER_LIMIT) fail($sformatf("testbench: %s not reached", what));
    end
  endtask

  task automatic test_protected_turnover();
    int lengths[3] = '{64, 128, 512};
    int spread_max = 0;
    longint protected_gap_max = 0;
    longint gap_max = 0;
    longint protected_gap_sum = 0;
    watchdog_limit = 400_000;
    set_sinks(SINK_PLAIN);
    setup.plain_ready_percent = 0;
    traffic.paced = 1'b0;
    traffic_enable <= 1'b1;

    for (int round = 0; round < NUM_PORTS; round++) begin
      int port = round;
      int waited = 0;
      longint first_end;
      longint last_end;
      mlw_frame protected_frame;

      // A one-cell frame presented on every port and held there by tready
      for (int p = 0; p < NUM_PORTS; p++) fill((p + 1) % NUM_PORTS, 1, 64, 0, p);
      wait_every_port_valid("a first beat on every port");

      // Maximum frames behind them, and the protected frame queued after the port chose
      for (int p = 0; p < NUM_PORTS; p++) fill((p + 1) % NUM_PORTS, 1, FRAME_MAX_BYTES, 0, p);
      protected_frame = traffic.make_frame((port + 2) % NUM_PORTS, lengths[round % 3],
                                           NUM_CLASSES - 1, 1 << port);
      traffic.add_directed(protected_frame);
      wait_ingress_idle();
      repeat (100) @(posedge clk);

      // Every port takes its last beat in the same cycle
      foreach (turnover_end[p]) begin
        turnover_end[p]  = -1;
        turnover_next[p] = -1;
      end
      turnover_watch = 1'b1;
      set_ready(100);
      while (protected_frame.delivered == 0 || !turnover_done()) begin
        @(posedge clk);
        if (++waited > TURNOVER_LIMIT) fail("testbench: the turnover did not finish");
      end
      turnover_watch = 1'b0;
      first_end = turnover_end[0];
      last_end  = turnover_end[0];
      foreach (turnover_end[p]) begin
        if (turnover_end[p] < first_end) first_end = turnover_end[p];
        if (turnover_end[p] > last_end) last_end = turnover_end[p];
        if (turnover_next[p] - turnover_end[p] > gap_max) gap_max = turnover_next[p] - turnover_end[p];
      end
      if (last_end != first_end) begin
        fail($sformatf(
             "testbench: round %0d, the ports took their last beats from cycle %0d to %0d",
             round,
             first_end,
             last_end
             ));
      end
      if (turnover_key[port] != protected_frame.key) begin
        fail($sformatf(
             "port %0d: another frame started ahead of the protected %s after the turnover in cycle %0d",
             port,
             frame_name(
                 protected_frame
             ),
             turnover_end[port]
             ));
      end
      protected_gap_sum += turnover_next[port] - turnover_end[port];
      if (turnover_next[port] - turnover_end[port] > protected_gap_max)
        protected_gap_max = turnover_next[port] - turnover_end[port];

      // Everything out before the next round
      waited = 0;
      while (scoreboard.outstanding != 0) begin
        @(posedge clk);
        if (++waited > 20 * TURNOVER_LIMIT) fail("testbench: the ports did not drain");
      end
      set_ready(0);
      repeat (20) @(posedge clk);
    end
    set_ready(100);
    drain();
    check_statistics();
    figure("protected frame's first beat after the turnover", $sformatf(
           "mean %.1f, at most %0d cycles over %0d rounds, bound %0d",
           real'(protected_gap_sum) / real'(NUM_PORTS),
           protected_gap_max,
           NUM_PORTS,
           LATENCY_BOUND
           ));
    figure("any port's first beat after the turnover", $sformatf("at most %0d cycles", gap_max));
    figure("protected-class ready cycles from E to first beat", $sformatf(
           "at most %0d over %0d frames, bound %0d", latency_ready_max, latency_checked,
           LATENCY_BOUND));
    if (latency_violations != 0) begin
      fail($sformatf(
           "%0d protected-class frames over the latency bound, first %s",
           latency_violations,
           latency_first_violation
           ));
    end
    if (latency_checked != NUM_PORTS) begin
      fail($sformatf("testbench: %0d protected-class frames measured, expected %0d",
                     latency_checked, NUM_PORTS));
    end
    if (drop_sum + pushout_sum != 0) fail("copies were lost with the buffer far from full");
    check_model();
    pass();
  endtask

  // TEST SELECTION
  initial begin
    int cycles;
    rst_n = 1'b1;
    traffic_enable = 1'b0;
    pause_directed = '0;
    feeding = 1'b0;
    feed_mode = FEED_NONE;
    watchdog_limit = 1_000_000;
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "none";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 0;
    if (!$value$plusargs("NAME=%s", list_name)) list_name = test;
    test_name = {BUILD_NAME, "_", list_name};
    rng = new(longint'(seed) + 5);
    setup = new(NUM_PORTS);
    scoreboard = new(NUM_PORTS, NUM_CLASSES);
    traffic = new(NUM_PORTS, NUM_CLASSES, seed, scoreboard);
    traffic.running = 1'b0;
    traffic.load_percent = 100;
    model = new(NUM_PORTS, NUM_CLASSES, NUM_CELLS, EXACT_VICTIM ? VICTIM_EXACT : VICTIM_QUASI);
    foreach (source_rng[p]) source_rng[p] = new(longint'(seed) * 7919 + longint'(p));
    foreach (reserve_now[q]) begin
      reserve_now[q] = (q % NUM_CLASSES == NUM_CLASSES - 1) ? PROTECTED_RESERVE : 0;
      reserve_old[q] = reserve_now[q];
      reserve_changed[q] = -100;
    end
    foreach (burst_left[p]) burst_left[p] = 0;
    foreach (is_hot[p]) is_hot[p] = 1'b0;
    burst_count = 0;
    burst_cells = 0;
    multicast_percent = 0;
    multicast_frames = 0;
    multicast_copies = 0;
    trial_victim = -1;
    $display("%s: seed %0d", test_name, seed);

    armed = 1'b0;
    $assertoff;
    #1;
    rst_n = 1'b0;

    // Random initial state can hide the first asynchronous edge, so the quiet-in-reset checks
    // and the bound checkers start after one clock edge in reset.
    @(posedge clk);
    armed <= 1'b1;
    #1;
    $asserton;
    repeat (3) @(posedge clk);
    release_reset();

    case (test)
      "hot_spot": test_hot_spot((cycles != 0) ? cycles : 150_000);
      "isolation": test_isolation((cycles != 0) ? cycles : 120_000);
      "pushout_toggle": test_pushout_toggle((cycles != 0) ? cycles : 25_000);
      "reserve_rewrite": test_reserve_rewrite((cycles != 0) ? cycles : 90_000);
      "own_queue": test_own_queue();
      "small_victims": test_small_victims();
      "head_in_transmission": test_head_in_transmission();
      "same_cycle_removal": test_same_cycle_removal();
      "max_paused_reserves": test_max_paused_reserves();
      "hot_spot_multicast": test_hot_spot_multicast((cycles != 0) ? cycles : 150_000);
      "release_during_pushout": test_release_during_pushout();
      "tail_drop_reserves": test_tail_drop_reserves();
      "reserve_cut_repeat": test_reserve_cut_repeat();
      "reserve_cut_stale": test_reserve_cut_stale();
      "reserve_cut_held": test_reserve_cut_held();
      "protected_turnover": test_protected_turnover();
      "first_cell_raise": test_first_cell_raise();
      "last_copy_promise": test_last_copy_promise();
      "exempt_reserve_cut": test_exempt_reserve_cut();
      "owed_room": test_owed_room();
      "lowered_raise": test_lowered_raise();
      "pushout_interlude": test_pushout_interlude();
      default: fail($sformatf("no test named %s", test));
    endcase
  end

endmodule
