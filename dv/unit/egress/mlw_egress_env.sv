// Egress unit environment: DUT, behavioral queue manager and cell buffer, sinks and scoreboard.
module mlw_egress_env
  import mlw_pkg::*;
  import mlw_egress_tb_pkg::*;
  import mlw_egress_drr_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input  logic clk,
    output logic done,
    output logic failed
);

  localparam int unsigned PROTECTED_CLASS = NUM_CLASSES - 1;
  localparam int unsigned DRR_CLASSES = NUM_CLASSES - 1;
  localparam int unsigned WARMUP_CYCLES = 5000;
  localparam int unsigned DRR_MIN_EVENTS = 20;  // exact fits and refills the rule test must see
  localparam int unsigned ORDER_MIN_EVENTS = 20;
  localparam int unsigned LATE_MARGIN_WINDOW = 80;  // cycles of cancelled dequeues, at least
  localparam int unsigned WORST_BANK = 0;
  localparam int unsigned WORST_FORCE_DELAY = 16;  // cycles from a release to the forced bank
  localparam int unsigned WORST_FORCED_CYCLES = 80;

  // DUT SIGNALS
  logic rst_n;
  logic [NUM_PORTS-1:0] m_axis_tvalid;
  logic [NUM_PORTS-1:0] m_axis_tready;
  logic [NUM_PORTS-1:0][BEAT_BITS-1:0] m_axis_tdata;
  logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] m_axis_tkeep;
  logic [NUM_PORTS-1:0] m_axis_tlast;
  logic [NUM_PORTS-1:0] egress_pause;
  count_t [NUM_QUEUES-1:0] queue_frames;
  entry_desc_t [NUM_QUEUES-1:0] queue_head;
  logic [NUM_QUEUES-1:0] queue_head_valid;
  logic egress_queue_dequeue_valid;
  queue_id_t egress_queue_dequeue_queue;
  entry_id_t egress_queue_dequeue_entry;
  logic queue_egress_response_valid;
  logic queue_egress_response_done;
  queue_id_t queue_egress_response_queue;
  frame_desc_t queue_egress_response_frame;
  logic egress_buffer_read_valid;
  cell_id_t egress_buffer_read_cell;
  cell_data_t buffer_egress_data;
  cell_id_t buffer_egress_link;
  logic buffer_egress_avoid_valid;
  bank_id_t buffer_egress_avoid_bank;
  logic egress_queue_release_valid;
  cell_id_t egress_queue_release_frame;
  quantum_t [NUM_CLASSES-1:0] csr_quantum;
  logic [NUM_PORTS-1:0] egress_csr_frame;

  // MODEL LINKS
  logic append_valid;
  queue_id_t append_queue;
  frame_desc_t append_frame;
  logic pushout_valid;
  queue_id_t pushout_queue;
  frame_desc_t pushout_frame;
  int free_cells;
  logic choice_valid = 1'b0;
  queue_id_t choice_queue = '0;

  // SCENARIO
  scenario_t scenario;
  string test_name;
  int pushout_percent;
  int bubble_percent;
  int cancel_percent;
  int avoid_percent;
  int forced_bank = -1;
  bit generating = 1'b0;
  bit draining = 1'b0;
  longint cycle = 0;
  string failure = "";

  // GENERATOR STATE
  copy_t pending[$];
  int pending_per_queue[NUM_QUEUES];
  int backlog_target[NUM_QUEUES];
  int unsigned next_uid = 1;
  longint protected_arrival[longint];

  // SCOREBOARD STATE
  expected_t expected_port[NUM_PORTS][$];
  expected_t current[NUM_PORTS];
  bit in_frame[NUM_PORTS];
  bit first_seen[NUM_PORTS];
  int unsigned beat_count[NUM_PORTS];
  longint last_tlast[NUM_PORTS];
  longint gap_start[NUM_PORTS];
  int unsigned gap_cancels[NUM_PORTS];  // cancelled dequeues since the tlast
  longint gap_restart[NUM_PORTS];  // cycle after the last cancelled answer of the gap, or -1
  bit gap_unqueued[NUM_PORTS];  // no frame queued or dequeued at some cycle of the gap
  longint choice_cycle[NUM_PORTS];
  int unsigned last_uid[NUM_QUEUES];
  logic [NUM_PORTS-1:0] pause_previous = '0;
  logic [NUM_PORTS-1:0] protected_eligible_previous = '0;
  longint share_bytes[NUM_QUEUES];
  bit backlog_lost[NUM_PORTS];

  // DRR REFERENCE
  mlw_egress_drr_model drr_model[NUM_PORTS];
  bit drr_backlogged[NUM_PORTS][];
  longint drr_head_bytes[NUM_PORTS][];
  bit drr_protected[NUM_PORTS];

  // MAC SINKS
  logic [NUM_PORTS-1:0] sink_ready;
  bit mac_fifo[NUM_PORTS][$];
  int mac_credit[NUM_PORTS];
  bit mac_in_frame[NUM_PORTS];
  bit mac_gap_due[NUM_PORTS];

  // TURNOVER GATE
  // While armed, a port that shows its tlast beat is held with tready low. Its MAC drains to seven
  // beats and stops, or drains empty in the rounds marked empty. When every port is held, all
  // take their tlast beat in the same cycle.
  logic [NUM_PORTS-1:0] at_tlast;
  logic turnover_release;
  bit turnover_armed = 1'b0;
  bit turnover_empty = 1'b0;
  longint turnover_next = 1000;
  longint turnover_cycle = -1;
  int turnover_rounds = 0;
  longint turnover_gap_count = 0;
  longint turnover_gap_expected = 0;
  longint turnover_gap_sum = 0;
  longint turnover_full_max = 0;
  longint turnover_empty_max = 0;
  longint turnover_round_max[longint];
  longint turnover_port_max[NUM_PORTS];
  longint turnover_protected_max = -1;
  int turnover_protected_port = -1;

  // COUNTS AND MEASUREMENTS
  longint appended_copies = 0;
  longint received_copies = 0;
  longint pushed_copies = 0;
  longint cancelled = 0;
  longint dequeued = 0;
  longint underruns = 0;
  longint choice_latency_max = 0;
  longint choice_latency_sum = 0;
  longint choice_latency_count = 0;
  longint gap_max = 0;
  longint cancel_gap_max = 0;  // longest gap after the last cancel, where a dequeue was cancelled
  longint cancel_gap_raw = 0;
  int unsigned cancel_gap_cancels = 0;
  longint gap_sum = 0;
  longint gap_count = 0;
  longint protected_latency_max = 0;
  longint protected_latency_count = 0;
  longint sent_bytes[NUM_PORTS];
  longint sent_frames[NUM_PORTS];
  int resets_applied = 0;

  // WINDOWS OF CANCELLED DEQUEUES
  bit window_open = 1'b0;
  longint window_opened = 0;
  longint window_next = 1000;
  int unsigned window_beat = 0;

  function automatic void fail(string message);
    if (!failed) begin
      failure = $sformatf("%0dx%0d: %s", NUM_PORTS, NUM_CLASSES, message);
    end
    failed = 1'b1;
    $display("[%0t] env %0dx%0d cycle %0d: %s", $time, NUM_PORTS, NUM_CLASSES, cycle, message);
  endfunction

  function automatic int unsigned queue_port(int unsigned q);
    return q / NUM_CLASSES;
  endfunction

  function automatic int unsigned queue_class(int unsigned q);
    return q % NUM_CLASSES;
  endfunction

  function automatic int unsigned queue_of(int unsigned port, int unsigned class_index);
    return port * NUM_CLASSES + class_index;
  endfunction

  // DUT AND MODELS
  mlw_egress #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .m_axis_tvalid              (m_axis_tvalid),
      .m_axis_tready              (m_axis_tready),
      .m_axis_tdata               (m_axis_tdata),
      .m_axis_tkeep               (m_axis_tkeep),
      .m_axis_tlast               (m_axis_tlast),
      .egress_pause               (egress_pause),
      .queue_frames               (queue_frames),
      .queue_head                 (queue_head),
      .queue_head_valid           (queue_head_valid),
      .egress_queue_dequeue_valid (egress_queue_dequeue_valid),
      .egress_queue_dequeue_queue (egress_queue_dequeue_queue),
      .egress_queue_dequeue_entry (egress_queue_dequeue_entry),
      .queue_egress_response_valid(queue_egress_response_valid),
      .queue_egress_response_done (queue_egress_response_done),
      .queue_egress_response_queue(queue_egress_response_queue),
      .queue_egress_response_frame(queue_egress_response_frame),
      .egress_buffer_read_valid   (egress_buffer_read_valid),
      .egress_buffer_read_cell    (egress_buffer_read_cell),
      .buffer_egress_data         (buffer_egress_data),
      .buffer_egress_link         (buffer_egress_link),
      .buffer_egress_avoid_valid  (buffer_egress_avoid_valid),
      .buffer_egress_avoid_bank   (buffer_egress_avoid_bank),
      .egress_queue_release_valid (egress_queue_release_valid),
      .egress_queue_release_frame (egress_queue_release_frame),
      .csr_quantum                (csr_quantum),
      .egress_csr_frame           (egress_csr_frame)
  );

  mlw_egress_queue_model #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .pushout_percent (pushout_percent),
      .bubble_percent  (bubble_percent),
      .cancel_percent  (cancel_percent),
      .choice_valid    (choice_valid),
      .choice_queue    (choice_queue),
      .append_valid    (append_valid),
      .append_queue    (append_queue),
      .append_frame    (append_frame),
      .dequeue_valid   (egress_queue_dequeue_valid),
      .dequeue_queue   (egress_queue_dequeue_queue),
      .dequeue_entry   (egress_queue_dequeue_entry),
      .response_valid  (queue_egress_response_valid),
      .response_done   (queue_egress_response_done),
      .response_queue  (queue_egress_response_queue),
      .response_frame  (queue_egress_response_frame),
      .pushout_valid   (pushout_valid),
      .pushout_queue   (pushout_queue),
      .pushout_frame   (pushout_frame),
      .queue_frames    (queue_frames),
      .queue_head      (queue_head),
      .queue_head_valid(queue_head_valid)
  );

  mlw_egress_buffer_model u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .avoid_percent(avoid_percent),
      .forced_bank  (forced_bank),
      .read_valid   (egress_buffer_read_valid),
      .read_cell    (egress_buffer_read_cell),
      .data         (buffer_egress_data),
      .link         (buffer_egress_link),
      .avoid_valid  (buffer_egress_avoid_valid),
      .avoid_bank   (buffer_egress_avoid_bank),
      .release_valid(egress_queue_release_valid),
      .release_frame(egress_queue_release_frame),
      .pushout_valid(pushout_valid),
      .pushout_frame(pushout_frame),
      .free_cells   (free_cells)
  );

  mlw_egress_order_model #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_order (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .enable                     (scenario.check_order),
      .m_axis_tvalid              (m_axis_tvalid),
      .m_axis_tready              (m_axis_tready),
      .m_axis_tkeep               (m_axis_tkeep),
      .m_axis_tlast               (m_axis_tlast),
      .egress_pause               (egress_pause),
      .queue_frames               (queue_frames),
      .queue_head_valid           (queue_head_valid),
      .egress_queue_dequeue_valid (egress_queue_dequeue_valid),
      .egress_queue_dequeue_queue (egress_queue_dequeue_queue),
      .queue_egress_response_valid(queue_egress_response_valid),
      .queue_egress_response_done (queue_egress_response_done),
      .queue_egress_response_queue(queue_egress_response_queue),
      .queue_egress_response_frame(queue_egress_response_frame),
      .egress_buffer_read_valid   (egress_buffer_read_valid),
      .egress_buffer_read_cell    (egress_buffer_read_cell),
      .buffer_egress_link         (buffer_egress_link),
      .buffer_egress_avoid_valid  (buffer_egress_avoid_valid),
      .buffer_egress_avoid_bank   (buffer_egress_avoid_bank)
  );

  always @(negedge clk) begin
    if (u_order.errors != 0 && !failed) begin
      fail(u_order.first_error);
    end
  end

  // CHOICE SNOOP
  // The dequeue grant is combinational inside the DUT, so it is captured at the falling edge,
  // where it has settled, and the queue model acts on it at the next rising edge.
  // In the worst-window test only the odd ports' dequeues are cancelled.
  always @(negedge clk) begin
    choice_valid = u_dut.dequeue_grant_valid
        && (!scenario.worst_window || queue_port(u_dut.dequeue_queue_next) % 2 == 1);
    choice_queue = u_dut.dequeue_queue_next;
  end

  // CYCLE COUNT
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // RESET OF THE TESTBENCH SIDE
  // The MAC client logic and the models are reset with the block, so every frame in flight is
  // forgotten.
  function automatic void forget_traffic();
    pending.delete();
    protected_arrival.delete();
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      pending_per_queue[q] = 0;
      last_uid[q] = 0;
      backlog_target[q] = scenario.backlog;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      drr_model[p].reset();
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      expected_port[p].delete();
      in_frame[p] = 1'b0;
      first_seen[p] = 1'b0;
      beat_count[p] = 0;
      last_tlast[p] = -1;
      gap_start[p] = -1;
      gap_cancels[p] = 0;
      gap_restart[p] = -1;
      gap_unqueued[p] = 1'b0;
      choice_cycle[p] = -1;
      mac_fifo[p].delete();
      mac_credit[p]   = 0;
      mac_in_frame[p] = 1'b0;
      mac_gap_due[p]  = 1'b0;
    end
    appended_copies = 0;
    received_copies = 0;
    pushed_copies   = 0;
  endfunction

  // FRAME GENERATOR
  function automatic int unsigned draw_bytes();
    int unsigned pick;
    if (scenario.fixed_bytes != 0) begin
      return scenario.fixed_bytes;
    end
    if (scenario.size_step != 0 && $urandom_range(99) < 75) begin
      return scenario.size_step * $urandom_range(scenario.max_bytes / scenario.size_step,
                                                 scenario.min_bytes / scenario.size_step);
    end
    pick = $urandom_range(99);
    if (pick < 25) begin
      return scenario.min_bytes;
    end else if (pick < 35) begin
      return scenario.max_bytes;
    end else if (pick < 45) begin
      return $urandom_range(scenario.min_bytes + 63, scenario.min_bytes);
    end
    return $urandom_range(scenario.max_bytes, scenario.min_bytes);
  endfunction

  // Even classes carry long frames and odd classes short ones, so a port alternates between them.
  function automatic int unsigned class_bytes(int unsigned class_index);
    if (class_index % 2 == 0) begin
      return $urandom_range(scenario.max_bytes, scenario.max_bytes - 511);
    end
    return $urandom_range(scenario.min_bytes + 255, scenario.min_bytes);
  endfunction

  function automatic int queued(int unsigned q);
    return int'(queue_frames[q]) + pending_per_queue[q];
  endfunction

  function automatic void make_frame();
    int unsigned first_queue;
    int unsigned class_index;
    int unsigned bytes;
    int unsigned uid;
    int frame;
    bit found;
    bit protected_rate;
    int unsigned destinations[$];

    found = 1'b0;
    protected_rate = 1'b0;

    // PROTECTED FRAME AT A RATE
    if (scenario.protected_per_mille > 0 && $urandom_range(
            999
        ) < scenario.protected_per_mille) begin
      int unsigned port;
      port = $urandom_range(NUM_PORTS - 1);
      first_queue = queue_of(port, PROTECTED_CLASS);
      if (queued(first_queue) == 0) begin
        found = 1'b1;
        protected_rate = 1'b1;
      end
    end

    // BACKLOG
    if (!found) begin
      int unsigned start;
      start = $urandom_range(NUM_QUEUES - 1);
      for (int unsigned offset = 0; offset < NUM_QUEUES; offset++) begin
        int unsigned q;
        int target;
        q = (start + offset) % NUM_QUEUES;
        target = (queue_class(q) == PROTECTED_CLASS) ? 0 : backlog_target[q];
        if (scenario.late_margin && queue_port(q) == 0) begin
          target = (queue_class(q) == PROTECTED_CLASS) ? 2 : 0;
        end
        if (scenario.worst_window && queue_port(q) % 2 == 0) begin
          target = (queue_class(q) == 0) ? 2 : 0;
        end
        if (queued(q) < target) begin
          first_queue = q;
          found = 1'b1;
          break;
        end
      end
    end
    if (!found) begin
      return;
    end

    class_index = queue_class(first_queue);
    destinations.push_back(queue_port(first_queue));
    if (!protected_rate && scenario.multicast_percent > 0 && $urandom_range(
            99
        ) < scenario.multicast_percent) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (p != queue_port(
                first_queue
            ) && $urandom_range(
                1
            ) == 1 && queued(
                queue_of(p, class_index)
            ) <= scenario.backlog) begin
          destinations.push_back(p);
        end
      end
    end

    if (scenario.late_margin) begin
      bytes = (queue_port(first_queue) == 0) ? scenario.max_bytes :
          $urandom_range(scenario.min_bytes + 63, scenario.min_bytes);
    end else if (scenario.worst_window && queue_port(first_queue) % 2 == 0) begin
      bytes = $urandom_range(MAX_FRAME_BYTES, MAX_FRAME_BYTES / 2);
    end else begin
      bytes = scenario.class_sizes ? class_bytes(class_index) : draw_bytes();
    end
    uid = next_uid;
    if (scenario.worst_window) begin
      // Long frames on the even ports sit in the forced bank, the odd ports' frames elsewhere
      frame = u_buffer.allocate_frame(
          bytes, uid, destinations.size(), (queue_port(first_queue) % 2 == 0) ?
          NUM_BANKS'(1) << WORST_BANK : ~(NUM_BANKS'(1) << WORST_BANK));
    end else begin
      frame = u_buffer.allocate_frame(bytes, uid, destinations.size());
    end
    if (frame < 0) begin
      return;
    end
    next_uid++;

    foreach (destinations[i]) begin
      copy_t item;
      item.queue = queue_id_t'(queue_of(destinations[i], class_index));
      item.frame.frame = cell_id_t'(frame);
      item.frame.cells = frame_cells_t'((bytes + CELL_BYTES - 1) / CELL_BYTES);
      item.frame.bytes = frame_bytes_t'(bytes);
      item.frame.multicast = (destinations.size() > 1);
      item.uid = uid;
      pending.push_back(item);
      pending_per_queue[item.queue]++;
    end
  endfunction

  // One unicast protected-class frame for the port, when its protected queue is empty
  function automatic void make_protected_frame(int unsigned port, int unsigned bytes);
    int frame;
    copy_t item;
    item.queue = queue_id_t'(queue_of(port, PROTECTED_CLASS));
    if (queued(item.queue) != 0) begin
      return;
    end
    frame = u_buffer.allocate_frame(bytes, next_uid, 1);
    if (frame < 0) begin
      return;
    end
    item.frame.frame = cell_id_t'(frame);
    item.frame.cells = frame_cells_t'((bytes + CELL_BYTES - 1) / CELL_BYTES);
    item.frame.bytes = frame_bytes_t'(bytes);
    item.frame.multicast = 1'b0;
    item.uid = next_uid;
    next_uid++;
    pending.push_back(item);
    pending_per_queue[item.queue]++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_valid <= 1'b0;
      append_queue <= '0;
      append_frame <= '0;
    end else begin
      if (generating && scenario.toggle_cycles != 0) begin
        for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
          bit flip;
          flip = ($urandom_range(scenario.toggle_cycles - 1) == 0);
          if (flip && queue_class(q) != PROTECTED_CLASS) begin
            backlog_target[q] = (backlog_target[q] == 0) ? scenario.backlog : 0;
          end
        end
      end
      if (generating && pending.size() < 2) begin
        make_frame();
      end
      append_valid <= 1'b0;
      if (pending.size() != 0) begin
        copy_t item;
        int unsigned port;
        item = pending.pop_front();
        pending_per_queue[item.queue]--;
        append_valid <= 1'b1;
        append_queue <= item.queue;
        append_frame <= item.frame;
        appended_copies++;
        port = queue_port(item.queue);
        // The append lands at the next edge, so the queue shows it two cycles from now.
        if (queue_class(item.queue) == PROTECTED_CLASS && queue_frames[item.queue] == 0) begin
          protected_arrival[longint'(item.uid)*NUM_PORTS+port] = cycle + 2;
        end
      end
    end
  end

  // PAUSE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_pause <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (draining) begin
          egress_pause[p] <= 1'b0;
        end else if (scenario.pause_per_mille > 0 && $urandom_range(
                999
            ) < scenario.pause_per_mille) begin
          egress_pause[p] <= !egress_pause[p];
        end
      end
    end
  end

  // SINKS
  // The MAC model holds up to eight beats and drains one every 4.096 cycles, with the preamble
  // and gap after each tlast. An empty FIFO while a frame is on the wire is an underrun.
  always_comb begin
    at_tlast = m_axis_tvalid & m_axis_tlast;
    turnover_release = turnover_armed && (at_tlast == '1) && (sink_ready == '1);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      m_axis_tready[p] = sink_ready[p] && (!turnover_armed || !at_tlast[p] || turnover_release);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sink_ready <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        bit held;
        held = turnover_armed && at_tlast[p] && !turnover_release;
        case (scenario.sink_mode)
          SINK_READY:  sink_ready[p] <= 1'b1;
          SINK_RANDOM: sink_ready[p] <= ($urandom_range(99) < scenario.ready_percent);
          default: begin
            if (m_axis_tvalid[p] && m_axis_tready[p]) begin
              mac_fifo[p].push_back(m_axis_tlast[p]);
            end
            if (!(held && !turnover_empty && mac_fifo[p].size() < int'(MAC_FIFO_BEATS))) begin
              mac_credit[p] += MAC_CREDIT_PER_CYCLE;
            end
            if (mac_gap_due[p]) begin
              if (mac_credit[p] >= int'(MAC_GAP_COST)) begin
                mac_credit[p] -= MAC_GAP_COST;
                mac_gap_due[p] = 1'b0;
              end
            end else if (mac_credit[p] >= int'(MAC_BEAT_COST)) begin
              if (mac_fifo[p].size() != 0) begin
                bit last;
                last = mac_fifo[p].pop_front();
                mac_credit[p] -= MAC_BEAT_COST;
                mac_in_frame[p] = !last;
                mac_gap_due[p]  = last;
              end else begin
                if (mac_in_frame[p] && !held) begin
                  underruns++;
                  fail($sformatf("MAC underrun on port %0d", p));
                end
                mac_credit[p] = int'(MAC_BEAT_COST);
              end
            end
            sink_ready[p] <= (mac_fifo[p].size() < int'(MAC_FIFO_BEATS));
          end
        endcase
      end

      // TURNOVER RELEASE
      if (turnover_release) begin
        turnover_armed = 1'b0;
        turnover_cycle = cycle;
        turnover_rounds++;
        turnover_round_max[cycle] = 0;
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          bit waiting;
          waiting = 1'b0;
          for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
            waiting |= (queue_frames[queue_of(p, c)] != 0);
          end
          turnover_gap_expected += (waiting && !egress_pause[p]) ? 1 : 0;
        end
        turnover_next = cycle + $urandom_range(400, 100);
      end
    end
  end

  // DEQUEUE MONITOR
  always @(posedge clk) begin
    if (rst_n && !failed) begin
      if (egress_queue_dequeue_valid) begin
        int unsigned q;
        int unsigned p;
        q = egress_queue_dequeue_queue;
        p = queue_port(q);
        if (q >= NUM_QUEUES) begin
          fail($sformatf("dequeue of queue %0d that does not exist", q));
        end else begin
          if (pause_previous[p]) begin
            fail($sformatf("port %0d chose a frame while paused", p));
          end
          if (queue_class(q) != PROTECTED_CLASS && protected_eligible_previous[p]) begin
            fail($sformatf(
                 "port %0d chose class %0d over an eligible protected frame", p, queue_class(q)));
          end
          choice_cycle[p] = cycle - 1;
        end
      end

      if (queue_egress_response_valid) begin
        int unsigned q;
        int unsigned p;
        q = queue_egress_response_queue;
        p = queue_port(q);
        if (queue_egress_response_done) begin
          expected_t item;
          item.uid = u_buffer.frame_uid[queue_egress_response_frame.frame];
          item.bytes = queue_egress_response_frame.bytes;
          item.queue = q;
          item.choice_cycle = choice_cycle[p];
          expected_port[p].push_back(item);
          dequeued++;
          if (cycle >= WARMUP_CYCLES && generating) begin
            share_bytes[q] += item.bytes;
          end
        end else begin
          cancelled++;
          gap_cancels[p]++;
          if (gap_start[p] >= 0) begin
            gap_restart[p] = cycle + 1;
          end
        end
      end

      // A pushout can take the frame that was queued at the tlast, and then the gap bound no
      // longer applies.
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        bit queued_frame;
        queued_frame = (expected_port[p].size() != 0);
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          queued_frame |= (queue_frames[queue_of(p, c)] != 0);
        end
        if (gap_start[p] >= 0 && !queued_frame) begin
          gap_unqueued[p] = 1'b1;
        end
      end

      if (pushout_valid) begin
        pushed_copies++;
      end

      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        int unsigned q;
        q = queue_of(p, PROTECTED_CLASS);
        protected_eligible_previous[p] = (queue_frames[q] != 0) && queue_head_valid[q];
        if (scenario.check_shares && generating && cycle >= WARMUP_CYCLES) begin
          for (int unsigned c = 0; c < DRR_CLASSES; c++) begin
            if (queue_frames[queue_of(p, c)] == 0) begin
              backlog_lost[p] = 1'b1;
            end
          end
        end
      end
      pause_previous = egress_pause;
    end
  end

  // DRR RULE
  // A choice shows as the registered dequeue one cycle later, so it is judged against the queue
  // state kept from the previous edge. The rule's deficits only differ from that cycle's for classes
  // that were empty, which a choice does not read.
  always @(posedge clk) begin
    if (rst_n && !failed && scenario.check_drr) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned c = 0; c < DRR_CLASSES; c++) begin
          drr_model[p].quantum[c] = longint'(csr_quantum[c]);
        end
      end

      if (egress_queue_dequeue_valid && egress_queue_dequeue_queue < NUM_QUEUES) begin
        int unsigned p;
        int unsigned c;
        p = queue_port(egress_queue_dequeue_queue);
        c = queue_class(egress_queue_dequeue_queue);
        if (drr_protected[p] && c != PROTECTED_CLASS) begin
          fail($sformatf("port %0d chose class %0d with a protected frame queued", p, c));
        end else if (c != PROTECTED_CLASS) begin
          int expected;
          int unsigned turn;
          turn = drr_model[p].turn;
          expected = drr_model[p].choose(drr_backlogged[p], drr_head_bytes[p], c);
          if (expected != int'(c)) begin
            fail($sformatf(
                 "port %0d chose class %0d where the DRR rule serves class %0d (turn %0d, deficit %0d, head %0d bytes)",
                 p,
                 c,
                 expected,
                 turn,
                 drr_model[p].deficit[turn],
                 drr_head_bytes[p][turn]
                 ));
          end
        end
      end

      if (queue_egress_response_valid && queue_egress_response_queue < NUM_QUEUES
          && int'(queue_egress_response_queue % NUM_CLASSES) != PROTECTED_CLASS) begin
        int unsigned p;
        p = queue_port(queue_egress_response_queue);
        if (queue_egress_response_done) begin
          drr_model[p].sent(queue_class(queue_egress_response_queue),
                            longint'(queue_egress_response_frame.bytes));
        end else begin
          drr_model[p].cancelled();
        end
      end

      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        drr_protected[p] = (queue_frames[queue_of(p, PROTECTED_CLASS)] != 0);
        for (int unsigned c = 0; c < DRR_CLASSES; c++) begin
          drr_backlogged[p][c] = (queue_frames[queue_of(p, c)] != 0);
          drr_head_bytes[p][c] = longint'(queue_head[queue_of(p, c)].frame.bytes);
        end
        drr_model[p].settle(drr_backlogged[p]);
      end
    end
  end

  // TURNOVER GAPS
  function automatic void record_turnover_gap(int unsigned port, longint gap);
    turnover_gap_count++;
    turnover_gap_sum += gap;
    if (gap > turnover_round_max[turnover_cycle]) begin
      turnover_round_max[turnover_cycle] = gap;
    end
    if (gap > turnover_port_max[port]) begin
      turnover_port_max[port] = gap;
    end
    if (turnover_empty && gap > turnover_empty_max) begin
      turnover_empty_max = gap;
    end else if (!turnover_empty && gap > turnover_full_max) begin
      turnover_full_max = gap;
    end
  endfunction

  // STREAM MONITOR
  always @(posedge clk) begin
    if (rst_n && !failed) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        // NO GAP INSIDE A FRAME FOR AN EIGHT-BEAT SINK
        if (scenario.sink_mode == SINK_MAC && in_frame[p] && m_axis_tready[p] && !m_axis_tvalid[p]) begin
          fail($sformatf("port %0d tvalid low inside a frame while tready is high", p));
        end

        // FIRST BEAT
        if (m_axis_tvalid[p] && !in_frame[p] && !first_seen[p]) begin
          first_seen[p] = 1'b1;
          if (expected_port[p].size() == 0) begin
            fail($sformatf("port %0d shows a beat with no frame dequeued", p));
            break;
          end
          current[p] = expected_port[p].pop_front();
          beat_count[p] = 0;
          if (current[p].choice_cycle >= 0) begin
            longint latency;
            latency = cycle - current[p].choice_cycle;
            choice_latency_sum += latency;
            choice_latency_count++;
            if (latency > choice_latency_max) begin
              choice_latency_max = latency;
            end
          end
          if (gap_start[p] >= 0) begin
            longint gap;
            longint bounded_gap;
            gap = cycle - gap_start[p];
            gap_sum += gap;
            gap_count++;
            if (gap > gap_max) begin
              gap_max = gap;
            end

            // A cancelled dequeue restarts the bound from the cycle after its answer
            bounded_gap = (gap_restart[p] > gap_start[p]) ? cycle - gap_restart[p] : gap;
            if (gap_cancels[p] != 0 && bounded_gap > cancel_gap_max) begin
              cancel_gap_max = bounded_gap;
              cancel_gap_raw = gap;
              cancel_gap_cancels = gap_cancels[p];
            end
            if (scenario.check_gap && bounded_gap > scenario.gap_bound && !gap_unqueued[p]) begin
              fail($sformatf(
                   "port %0d waited %0d cycles from tlast to the next first beat, %0d of them after the last of %0d cancelled dequeues",
                   p,
                   gap,
                   bounded_gap,
                   gap_cancels[p]
                   ));
            end
            if (scenario.turnover && gap_start[p] == turnover_cycle) begin
              record_turnover_gap(p, gap);
            end
            gap_start[p] = -1;
          end
          if (queue_class(current[p].queue) == PROTECTED_CLASS) begin
            longint key;
            key = longint'(current[p].uid) * NUM_PORTS + p;
            if (protected_arrival.exists(key)) begin
              longint start;
              longint latency;
              start = protected_arrival[key];
              if (last_tlast[p] > start) begin
                start = last_tlast[p];
              end
              latency = cycle - start;
              if (scenario.turnover && last_tlast[p] == turnover_cycle
                  && latency > turnover_protected_max) begin
                turnover_protected_max  = latency;
                turnover_protected_port = p;
              end
              protected_latency_count++;
              if (latency > protected_latency_max) begin
                protected_latency_max = latency;
              end
              if (scenario.check_protected && latency > PROTECTED_BOUND) begin
                fail($sformatf("protected frame on port %0d took %0d cycles", p, latency));
              end
              protected_arrival.delete(key);
            end
          end
        end

        // ACCEPTED BEAT
        if (m_axis_tvalid[p] && m_axis_tready[p]) begin
          int unsigned remaining;
          logic [BEAT_BYTES-1:0] keep;
          in_frame[p] = 1'b1;
          remaining = current[p].bytes - beat_count[p] * BEAT_BYTES;
          keep = (remaining >= BEAT_BYTES) ? '1 : BEAT_BYTES'((1 << remaining) - 1);
          if (m_axis_tkeep[p] !== keep) begin
            fail($sformatf(
                 "port %0d frame %0d beat %0d tkeep %h, expected %h",
                 p,
                 current[p].uid,
                 beat_count[p],
                 m_axis_tkeep[p],
                 keep
                 ));
          end
          if (m_axis_tlast[p] !== (remaining <= BEAT_BYTES)) begin
            fail($sformatf(
                 "port %0d frame %0d beat %0d tlast %b with %0d bytes left",
                 p,
                 current[p].uid,
                 beat_count[p],
                 m_axis_tlast[p],
                 remaining
                 ));
          end
          for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
            if (keep[i] && m_axis_tdata[p][i*8+:8] !== payload_byte(
                    current[p].uid, beat_count[p] * BEAT_BYTES + i
                )) begin
              fail($sformatf(
                   "port %0d frame %0d byte %0d differs",
                   p,
                   current[p].uid,
                   beat_count[p] * BEAT_BYTES + i
                   ));
              break;
            end
          end
          sent_bytes[p] += $countones(m_axis_tkeep[p]);
          if (m_axis_tlast[p]) begin
            sent_frames[p]++;
          end
          beat_count[p]++;

          if (m_axis_tlast[p]) begin
            int unsigned q;
            q = current[p].queue;
            if (current[p].uid <= last_uid[q]) begin
              fail($sformatf(
                   "queue %0d sent frame %0d after frame %0d", q, current[p].uid, last_uid[q]));
            end
            last_uid[q] = current[p].uid;
            received_copies++;
            in_frame[p] = 1'b0;
            first_seen[p] = 1'b0;
            last_tlast[p] = cycle;
            gap_start[p] = -1;
            gap_cancels[p] = 0;
            gap_restart[p] = -1;
            gap_unqueued[p] = 1'b0;
            if (!egress_pause[p]) begin
              for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
                if (queue_frames[queue_of(p, c)] != 0) begin
                  gap_start[p] = cycle;
                end
              end
            end
          end
        end
      end
    end
  end

  // QUANTA
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (scenario.near_quanta) begin
        csr_quantum[c] = quantum_t'(MAX_FRAME_BYTES + 512 * (c % 3));
      end else if (scenario.spread_quanta) begin
        csr_quantum[c] = quantum_t'(MAX_FRAME_BYTES * (1 + c % 4) + 512 * (c % 3));
      end else begin
        csr_quantum[c] = quantum_t'(MAX_FRAME_BYTES);
      end
    end
  end

  // SHARES
  function automatic void check_shares();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      real rounds[$];
      real least;
      real most;
      if (DRR_CLASSES < 2) begin
        return;
      end
      if (backlog_lost[p]) begin
        fail($sformatf("port %0d lost its lower-class backlog, so shares cannot be judged", p));
        return;
      end
      for (int unsigned c = 0; c < DRR_CLASSES; c++) begin
        rounds.push_back(real'(share_bytes[queue_of(p, c)]) / real'(csr_quantum[c]));
      end
      least = rounds[0];
      most  = rounds[0];
      foreach (rounds[c]) begin
        if (rounds[c] < least) begin
          least = rounds[c];
        end
        if (rounds[c] > most) begin
          most = rounds[c];
        end
      end
      if (most - least > SHARE_BOUND) begin
        fail($sformatf("port %0d DRR shares differ by %0.2f rounds", p, most - least));
      end
      if (p == 0) begin
        $display("env %0dx%0d port 0 DRR rounds per class (bytes / quantum):", NUM_PORTS,
                 NUM_CLASSES);
        foreach (rounds[c]) begin
          $display("  class %0d quantum %0d bytes %0d rounds %0.2f", c, csr_quantum[c],
                   share_bytes[queue_of(p, c)], rounds[c]);
        end
      end
    end
  endfunction

  // DRR SHARES
  // Every byte the design sent per class must match the bytes of the frames the rule chose, and
  // the run must have met the cases that the rule decides on an exact fit and after a refill.
  function automatic void check_drr_shares();
    int unsigned exact_fits;
    int unsigned refills;
    exact_fits = 0;
    refills = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      longint total;
      int unsigned fewest_visits;
      total = 0;
      fewest_visits = drr_model[p].visits[0];
      for (int unsigned c = 0; c < DRR_CLASSES; c++) begin
        total += drr_model[p].sent_bytes[c];
        if (drr_model[p].visits[c] < fewest_visits) begin
          fewest_visits = drr_model[p].visits[c];
        end
        if (drr_model[p].sent_bytes[c] != drr_model[p].rule_bytes[c]) begin
          fail($sformatf(
               "port %0d class %0d sent %0d bytes where the DRR rule sends %0d",
               p,
               c,
               drr_model[p].sent_bytes[c],
               drr_model[p].rule_bytes[c]
               ));
        end
      end
      exact_fits += drr_model[p].exact_fits;
      refills += drr_model[p].refills;
      if (p == 0) begin
        $display("env %0dx%0d port 0 DRR shares over at least %0d visits per class:", NUM_PORTS,
                 NUM_CLASSES, fewest_visits);
        for (int unsigned c = 0; c < DRR_CLASSES; c++) begin
          $display("  class %0d quantum %0d visits %0d bytes %0d share %0.4f rule %0.4f", c,
                   drr_model[p].quantum[c], drr_model[p].visits[c], drr_model[p].sent_bytes[c],
                   real'(drr_model[p].sent_bytes[c]) / real'(total),
                   real'(drr_model[p].rule_bytes[c]) / real'(total));
        end
      end
    end
    $display("env %0dx%0d DRR rule: %0d exact fits and %0d refills after a reset deficit",
             NUM_PORTS, NUM_CLASSES, exact_fits, refills);
    if (DRR_CLASSES >= 2 && (exact_fits < DRR_MIN_EVENTS || refills < DRR_MIN_EVENTS)) begin
      fail($sformatf(
           "only %0d exact fits and %0d refills, fewer than %0d each",
           exact_fits,
           refills,
           DRR_MIN_EVENTS
           ));
    end
  endfunction

  // READ ORDER COUNTS
  // A level that never met a lower one leaves its place in the order untested. Late and plain
  // refills meet starts on every build. Only a common turnover at 16 ports makes many starts due,
  // so the smaller builds are checked read by read but not counted for every level. Late refills
  // and due starts share the top level, where they must also have met each other.
  function automatic void check_order_counts();
    string names[5] = '{"late", "due", "protected", "start", "refill"};
    string text;
    bit all_levels;
    text = "";
    for (int unsigned l = 0; l < 5; l++) begin
      text = {
        text, $sformatf(" %s %0d/%0d", names[l], u_order.level_wins[l], u_order.level_passed[l])
      };
    end
    $display("env %0dx%0d %s: %0d reads in order; grants/passed over per level:%s", NUM_PORTS,
             NUM_CLASSES, test_name, u_order.decisions, text);
    $display(
        "env %0dx%0d %s: a late refill waited at most %0d cycles from its first decision, with at most %0d reads served ahead of it",
        NUM_PORTS, NUM_CLASSES, test_name, u_order.late_wait_max, u_order.late_passed_max);
    $display(
        "env %0dx%0d %s: a top-level read waited at most %0d decisions, passed at most %0d times and kept out by the forced bank at most %0d times; late refills and due starts met %0d times",
        NUM_PORTS, NUM_CLASSES, test_name, u_order.top_wait_max, u_order.top_passed_max,
        u_order.top_blocked_max, u_order.top_mixed);
    if (scenario.worst_window) begin
      $display(
          "env %0dx%0d %s: %0d decisions with at least %0d late refills and %0d due starts waiting at the top and a late refill kept out by the forced bank; a late refill waited at most %0d decisions at the top",
          NUM_PORTS, NUM_CLASSES, test_name, u_order.worst_decisions, (NUM_PORTS + 3) / 4,
          (NUM_PORTS + 3) / 4, u_order.late_top_wait_max);
      // Only at 16 ports does the margin leave little room for forced decisions. The smaller
      // builds cover the worst case on paper, and their windows come up only a few times.
      if (NUM_PORTS >= 16 && u_order.worst_decisions < ORDER_MIN_EVENTS) begin
        fail($sformatf("the worst window came up in only %0d decisions", u_order.worst_decisions));
      end
      return;
    end
    if (scenario.late_margin) begin
      return;
    end
    all_levels = scenario.turnover && NUM_PORTS >= 16;
    for (int unsigned l = 0; l < 4; l++) begin
      if ((all_levels || l == 0) && u_order.level_wins[l] < ORDER_MIN_EVENTS) begin
        fail($sformatf("only %0d %s reads won the slot", u_order.level_wins[l], names[l]));
      end
    end
    if (all_levels && u_order.top_mixed < ORDER_MIN_EVENTS) begin
      fail($sformatf("late refills and due starts met only %0d times", u_order.top_mixed));
    end
    for (int unsigned l = 2; l < 5; l++) begin
      if ((all_levels || l == 4) && u_order.level_passed[l] < ORDER_MIN_EVENTS) begin
        fail($sformatf(
             "a %s read lost to a higher level only %0d times", names[l], u_order.level_passed[l]));
      end
    end
  endfunction

  function automatic bit all_idle();
    if (pending.size() != 0) begin
      return 1'b0;
    end
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (queue_frames[q] != 0) begin
        return 1'b0;
      end
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (expected_port[p].size() != 0 || in_frame[p] || first_seen[p] || m_axis_tvalid[p]) begin
        return 1'b0;
      end
    end
    return !egress_queue_dequeue_valid && !queue_egress_response_valid && !egress_buffer_read_valid;
  endfunction

  // TEST SEQUENCE
  initial begin
    bit known;
    int quiet;
    longint reset_at[$];
    done   = 1'b0;
    failed = 1'b0;
    rst_n  = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "egress_smoke";
    end
    scenario = scenario_for(test_name, known);
    if (!known) begin
      fail($sformatf("unknown test %s", test_name));
    end
    begin
      int cycles;
      if ($value$plusargs("cycles=%d", cycles)) begin
        scenario.cycles = cycles;
      end
    end
    pushout_percent = scenario.pushout_percent;
    bubble_percent  = scenario.bubble_percent;
    cancel_percent  = scenario.cancel_percent;
    avoid_percent   = scenario.avoid_percent;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      share_bytes[q] = 0;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      sent_bytes[p] = 0;
      sent_frames[p] = 0;
      backlog_lost[p] = 1'b0;
      drr_model[p] = new(DRR_CLASSES);
      drr_backlogged[p] = new[DRR_CLASSES];
      drr_head_bytes[p] = new[DRR_CLASSES];
      drr_protected[p] = 1'b0;
      turnover_port_max[p] = 0;
    end
    for (int r = 0; r < scenario.resets; r++) begin
      reset_at.push_back(longint'($urandom_range(scenario.cycles - 200, 200)));
    end
    forget_traffic();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    generating = 1'b1;

    // TRAFFIC
    for (int c = 0; c < scenario.cycles && !failed; c++) begin
      @(negedge clk);
      if (scenario.turnover && !turnover_armed && cycle >= turnover_next) begin
        turnover_empty = (turnover_rounds % 2) == 1;
        turnover_armed = 1'b1;
        make_protected_frame($urandom_range(NUM_PORTS - 1), draw_bytes());
      end

      // Short protected frames just after the release make their ports turn over a second time
      // while others still wait for their first cells.
      if (scenario.turnover_protected && turnover_cycle >= 0 && cycle == turnover_cycle + 2) begin
        int unsigned first;
        first = $urandom_range(NUM_PORTS - 1);
        for (int unsigned k = 0; k < NUM_PORTS / 2; k++) begin
          make_protected_frame((first + 2 * k) % NUM_PORTS, $urandom_range(512, 64));
        end
      end
      // Every dequeue of a lower class is cancelled for a while, so the ports that end a frame
      // in that time all wait past OVERDUE_WAIT. The window closes as port 0 takes a chosen beat
      // of its cell, so its next refill comes up while their overdue starts queue for the slot.
      if (scenario.late_margin) begin
        if (!window_open && cycle >= window_next) begin
          cancel_percent = 100;
          window_open = 1'b1;
          window_opened = cycle;
          window_beat = $urandom_range(BEATS_PER_CELL - 1, BEATS_PER_CELL / 2);
        end else if (window_open && cycle - window_opened >= LATE_MARGIN_WINDOW
                     && m_axis_tvalid[0] && m_axis_tready[0]
                     && beat_count[0] % BEATS_PER_CELL == window_beat) begin
          cancel_percent = 0;
          window_open = 1'b0;
          window_next = cycle + $urandom_range(250, 150);
        end
      end
      // WORST WINDOW
      // From each release the odd ports' dequeues are cancelled for a time that steps over
      // the rounds, so their starts reach the top level at every phase of the even ports'
      // refills. Once the even ports have read their starts, every read of their bank forces
      // that bank in the next cycle.
      if (scenario.worst_window && turnover_cycle >= 0) begin
        if (cycle == turnover_cycle + 1) begin
          cancel_percent = 100;
        end
        if (cycle == turnover_cycle + 1 + WORST_FORCE_DELAY) begin
          forced_bank = int'(WORST_BANK);
        end
        if (cycle == turnover_cycle + 1 + 4 + (turnover_rounds * 7) % 29) begin
          cancel_percent = 0;
        end
        if (cycle == turnover_cycle + 1 + WORST_FORCED_CYCLES) begin
          forced_bank = -1;
        end
      end
      foreach (reset_at[r]) begin
        if (reset_at[r] == c) begin
          rst_n = 1'b0;
          resets_applied++;
          forget_traffic();
          repeat (3) @(negedge clk);
          forget_traffic();
          rst_n = 1'b1;
        end
      end
    end

    // DRAIN
    generating = 1'b0;
    turnover_armed = 1'b0;
    draining = 1'b1;
    pushout_percent = 0;
    cancel_percent = 0;
    avoid_percent = 0;
    forced_bank = -1;
    quiet = 0;
    while (!failed && quiet < 20) begin
      @(negedge clk);
      quiet = all_idle() ? quiet + 1 : 0;
    end

    // FINAL CHECKS
    if (!failed) begin
      if (u_queue.errors != 0) begin
        fail(u_queue.first_error);
      end else if (u_buffer.errors != 0) begin
        fail(u_buffer.first_error);
      end else if (free_cells != 4096) begin
        fail($sformatf("%0d cells still held after the drain", 4096 - free_cells));
      end else if (appended_copies != received_copies + pushed_copies) begin
        fail($sformatf(
             "%0d copies appended, %0d sent, %0d pushed out",
             appended_copies,
             received_copies,
             pushed_copies
             ));
      end
    end
    if (!failed && scenario.check_shares) begin
      check_shares();
    end
    if (!failed && scenario.check_drr) begin
      check_drr_shares();
    end

    $display(
        "env %0dx%0d %s: %0d frames dequeued, %0d cancelled, %0d pushed out, %0d reads, %0d avoid cycles",
        NUM_PORTS, NUM_CLASSES, test_name, dequeued, cancelled, pushed_copies, u_buffer.reads,
        u_buffer.avoided_cycles);
    if (choice_latency_count != 0) begin
      $display("env %0dx%0d %s: choice to first beat max %0d mean %0.1f cycles over %0d frames",
               NUM_PORTS, NUM_CLASSES, test_name, choice_latency_max,
               real'(choice_latency_sum) / real'(choice_latency_count), choice_latency_count);
    end
    if (gap_count != 0) begin
      $display(
          "env %0dx%0d %s: tlast to next first beat (next frame queued) max %0d mean %0.1f cycles over %0d gaps",
          NUM_PORTS, NUM_CLASSES, test_name, gap_max, real'(gap_sum) / real'(gap_count), gap_count);
    end
    if (cancelled != 0) begin
      $display(
          "env %0dx%0d %s: after a cancelled dequeue, the next first beat came at most %0d cycles after the last cancel (%0d after the tlast, %0d cancels)",
          NUM_PORTS, NUM_CLASSES, test_name, cancel_gap_max, cancel_gap_raw, cancel_gap_cancels);
    end
    if (protected_latency_count != 0) begin
      $display(
          "env %0dx%0d %s: protected class arrival (or tlast) to first beat max %0d cycles over %0d frames",
          NUM_PORTS, NUM_CLASSES, test_name, protected_latency_max, protected_latency_count);
    end
    if (scenario.turnover) begin
      string  ports;
      longint round_sum;
      round_sum = 0;
      foreach (turnover_round_max[r]) begin
        round_sum += turnover_round_max[r];
      end
      ports = "";
      foreach (turnover_port_max[p]) begin
        ports = {ports, $sformatf(" %0d", turnover_port_max[p])};
      end
      $display(
          "env %0dx%0d %s: %0d rounds of every port turning over in one cycle, tlast to next first beat max %0d with full sinks and %0d with empty sinks, mean %0.1f, slowest port per round mean %0.1f",
          NUM_PORTS, NUM_CLASSES, test_name, turnover_rounds, turnover_full_max,
          turnover_empty_max, real'(turnover_gap_sum) / real'(turnover_gap_count),
          real'(round_sum) / real'(turnover_rounds));
      $display("env %0dx%0d %s: worst gap per port:%s", NUM_PORTS, NUM_CLASSES, test_name, ports);
      $display(
          "env %0dx%0d %s: protected frame after a turnover, tlast to first beat max %0d (port %0d)",
          NUM_PORTS, NUM_CLASSES, test_name, turnover_protected_max, turnover_protected_port);
      if (turnover_rounds < 10) begin
        fail($sformatf("only %0d turnover rounds", turnover_rounds));
      end else if (turnover_gap_count != turnover_gap_expected) begin
        fail($sformatf(
             "%0d turnover gaps measured where %0d ports had a frame queued",
             turnover_gap_count,
             turnover_gap_expected
             ));
      end else if (turnover_protected_max < 0) begin
        fail("no protected frame was sent straight after a turnover");
      end
    end
    if (scenario.sink_mode == SINK_MAC) begin
      longint total;
      total = 0;
      foreach (sent_bytes[p]) begin
        total += sent_bytes[p] + 20 * sent_frames[p];
      end
      $display(
          "env %0dx%0d %s: %0d MAC underruns, wire load with preamble and gap %0.3f of line rate",
          NUM_PORTS, NUM_CLASSES, test_name, underruns,
          real'(total) * 8.0 / (real'(cycle) * 15.625 * NUM_PORTS));
    end
    if (scenario.check_order) begin
      check_order_counts();
    end
    if (scenario.resets != 0) begin
      $display("env %0dx%0d %s: %0d resets applied under traffic", NUM_PORTS, NUM_CLASSES,
               test_name, resets_applied);
      if (resets_applied != scenario.resets) begin
        fail("not every planned reset was applied");
      end
    end
    done = 1'b1;
  end

endmodule
