// Invariants of the admission engine, bound into every mlw_admission instance.
module mlw_admission_checker
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned NUM_CELLS = 4096,
    parameter bit EXACT_VICTIM = 1'b0,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned QUEUE_INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned PENDING_FRAMES_W = $clog2(2 * REPLICATOR_DEPTH + 1),
    localparam int unsigned SLOT_COUNT_W = $clog2(REPLICATOR_DEPTH + 1),
    localparam int unsigned PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned NEED_W = FRAME_CELLS_W + PORT_INDEX_W + 1,
    localparam int unsigned OWED_W = $clog2(NUM_PORTS * MAX_FRAME_CELLS + 1),
    localparam int unsigned HELD_W = COUNT_W + QUEUE_INDEX_W,
    localparam int unsigned CLASS_INDEX_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int unsigned PROMISE_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic ingress_admission_valid_s1,
    input slot_cell_t ingress_admission_cell_s1,
    input logic ingress_admission_fire_s1,
    input logic admission_ingress_write_s1,
    input logic admission_ingress_drop_s1,

    input count_t queue_free_entries,
    input count_t [NUM_QUEUES-1:0] queue_frames,
    input count_t [NUM_QUEUES-1:0] queue_length,
    input entry_desc_t [NUM_QUEUES-1:0] queue_head,
    input logic [NUM_QUEUES-1:0] queue_head_valid,
    input count_t [NUM_QUEUES-1:0] csr_reserve,
    input logic csr_pushout_enable,

    input logic queue_admission_pushout_ready,
    input logic admission_queue_pushout_valid,
    input queue_id_t admission_queue_pushout_queue,
    input logic queue_admission_response_valid,
    input logic queue_admission_response_done,
    input queue_id_t queue_admission_response_queue,
    input logic queue_egress_response_valid,
    input logic queue_egress_response_done,
    input queue_id_t queue_egress_response_queue,

    input count_t admission_csr_held_cells,
    input count_t admission_csr_held_entries,
    input queue_id_t admission_csr_max_queue,
    input count_t admission_csr_max_key,

    input count_t [NUM_QUEUES-1:0] used,
    input count_t [NUM_QUEUES-1:0] pending,
    input logic [NUM_QUEUES-1:0][PENDING_FRAMES_W-1:0] pending_frames,
    input count_t total_pending_frames,
    input logic [1:0][SLOT_COUNT_W-1:0] fifo_slots_q,
    input logic [NEED_W-1:0] shared_rest_q,
    input logic [NUM_QUEUES-1:0][OWED_W-1:0] reserved_rest,
    input count_t promised_cells,
    input logic pushout_counted,
    input logic promise_awaiting_q,
    input frame_cells_t promise_estimate_q,
    input logic promise_awaiting_multicast_q,
    input cell_id_t promise_awaiting_frame_q,
    input logic [PROMISE_DEPTH-1:0] promise_valid_q,
    input cell_id_t [PROMISE_DEPTH-1:0] promise_frame_q,
    input frame_cells_t [PROMISE_DEPTH-1:0] promise_cells_q,
    input logic [HELD_W-1:0] held_cells,
    input logic [HELD_W-1:0] held_entries_q,
    input logic [OWED_W-1:0] owed_total_q,
    input logic [HELD_W-1:0] shortfall_q,
    input logic [NUM_QUEUES-1:0][OWED_W-1:0] queue_shortfall_q,
    input logic tail_write_d1_q,
    input logic [QUEUE_INDEX_W-1:0] write_queue_d1,
    input logic [OWED_W-1:0] shortfall_add,
    input logic [HELD_W-1:0] tail_need,
    input logic prepared_exact,
    input logic tail_write,
    input logic [NUM_PORTS-1:0] guard_q,
    input logic [HELD_W-1:0] raise_q,
    input count_t [NUM_QUEUES-1:0] queue_raise_q,
    input logic raise_pending_q,
    input logic cell_charged,
    input logic charge_exempt,
    input logic [QUEUE_INDEX_W-1:0] charge_queue,
    input logic [NUM_PORTS-1:0] tail_mode_q
);

  localparam int unsigned PROTECTED_CLASS = NUM_CLASSES - 1;
  localparam int unsigned COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int unsigned PROMISED_MAX = 18 * MAX_FRAME_CELLS;
  localparam int unsigned REST_MAX = NUM_PORTS * MAX_FRAME_CELLS;

  int unsigned held_cells_now;
  int unsigned held_entries_now;
  int unsigned owed_total_now;
  int unsigned shortfall_now;
  int unsigned key_now[NUM_QUEUES];
  int unsigned key_largest;
  logic keys_changed;
  int unsigned stable_cycles;
  int unsigned cycles_out_of_reset;

  // REFERENCE VALUES FROM THE DEFINITIONS
  always_comb begin
    held_cells_now = 0;
    held_entries_now = 0;
    key_largest = 0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      int unsigned reserve;
      int unsigned length;
      int unsigned consumed;
      reserve  = int'(csr_reserve[queue]);
      length   = int'(queue_length[queue]);
      consumed = int'(queue_frames[queue]) + int'(pending_frames[queue]);
      if (reserve > int'(used[queue])) held_cells_now += reserve - int'(used[queue]);
      if (reserve > consumed) held_entries_now += reserve - consumed;
      key_now[queue] = 0;
      if ((queue % NUM_CLASSES) != PROTECTED_CLASS && queue_frames[queue] != '0 &&
          length >= reserve + (queue_head_valid[queue] ? int'(queue_head[queue].frame.cells) :
          int'(MAX_FRAME_CELLS))) begin
        key_now[queue] = length - reserve;
      end
      if (key_now[queue] > key_largest) key_largest = key_now[queue];
    end
  end

  int unsigned held_cells_past1;
  int unsigned held_cells_past2;
  int unsigned held_entries_past1;
  int unsigned held_entries_past2;
  int unsigned key_past1[NUM_QUEUES];
  int unsigned key_past2[NUM_QUEUES];
  int unsigned key_largest_past1;
  int unsigned key_largest_past2;
  logic [QUEUE_INDEX_W-1:0] max_past1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_out_of_reset <= 0;
      stable_cycles <= 0;
    end else begin
      if (cycles_out_of_reset < 1000) cycles_out_of_reset <= cycles_out_of_reset + 1;
      stable_cycles <= keys_changed ? 0 : stable_cycles + 1;
    end
  end

  always_ff @(posedge clk) begin
    held_cells_past1 <= held_cells_now;
    held_cells_past2 <= held_cells_past1;
    held_entries_past1 <= held_entries_now;
    held_entries_past2 <= held_entries_past1;
    key_past1 <= key_now;
    key_past2 <= key_past1;
    key_largest_past1 <= key_largest;
    key_largest_past2 <= key_largest_past1;
    max_past1 <= admission_csr_max_queue[QUEUE_INDEX_W-1:0];
  end

  always_comb begin
    keys_changed = (cycles_out_of_reset == 0);
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      if (key_now[queue] != key_past1[queue]) keys_changed = 1'b1;
    end
  end

  function automatic int unsigned saturate(int unsigned value);
    return (value > COUNT_MAX) ? COUNT_MAX : value;
  endfunction

  // WRITE SLOT
  a_slot_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_admission_valid_s1 |-> (admission_ingress_write_s1 != admission_ingress_drop_s1));

  a_slot_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ingress_admission_valid_s1 |-> !admission_ingress_write_s1 && !admission_ingress_drop_s1);

  a_error_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_admission_valid_s1 && ingress_admission_cell_s1.error |-> admission_ingress_drop_s1);

  // RUNNING TOTALS AGAINST THE FULL SUMS
  // Held entries follow the removals one cycle late.
  a_held_cells_total :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held_cells) == held_cells_now);

  a_held_entries_total :
  assert property (@(posedge clk) disable iff (!rst_n)
    cycles_out_of_reset >= 1 |-> int'(held_entries_q) == held_entries_past1);

  always_comb begin
    owed_total_now = 0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      owed_total_now += int'(reserved_rest[queue]);
    end
  end

  a_owed_total :
  assert property (@(posedge clk) disable iff (!rst_n) int'(owed_total_q) == owed_total_now);

  always_comb begin
    shortfall_now = 0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      shortfall_now += int'(queue_shortfall_q[queue]);
    end
  end

  a_shortfall_total :
  assert property (@(posedge clk) disable iff (!rst_n) int'(shortfall_q) == shortfall_now);

  // The registered need against the full sum, with the written queue's new shortfall
  int unsigned tail_need_now;

  always_comb begin
    tail_need_now = MAX_FRAME_CELLS + int'(shared_rest_q) + shortfall_now;
    if (tail_write_d1_q) begin
      tail_need_now = tail_need_now - int'(queue_shortfall_q[write_queue_d1]) + int'(shortfall_add);
    end
  end

  a_tail_need :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tail_need) == tail_need_now);

  // Removals seen in one cycle are on different queues.
  a_removals_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_egress_response_valid && queue_egress_response_done && queue_admission_response_valid &&
        queue_admission_response_done |->
        queue_egress_response_queue != queue_admission_response_queue);

  // HELD SUMS WITHIN THEIR TWO-CYCLE LAG
  a_held_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
    cycles_out_of_reset >= 2 |-> int'(admission_csr_held_cells) == saturate(
      held_cells_past2
  ));

  a_held_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
    cycles_out_of_reset >= 2 |-> int'(admission_csr_held_entries) == saturate(
      held_entries_past2
  ));

  // COUNTERS NEVER WRAP
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    a_used_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) int'(used[queue]) <= NUM_CELLS);
    a_pending_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) int'(pending[queue]) <= NUM_CELLS);
    a_pending_frames_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(pending_frames[queue]) <= 2 * REPLICATOR_DEPTH);
  end

  a_shared_rest_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(shared_rest_q) <= REST_MAX);

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_rest
    a_reserved_rest_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) int'(reserved_rest[queue]) <= REST_MAX);
  end

  a_fifo_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(fifo_slots_q[0]) <= REPLICATOR_DEPTH && int'(fifo_slots_q[1]) <= REPLICATOR_DEPTH);

  a_promised_entries_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
    total_pending_frames <= queue_free_entries);

  a_promised_cells_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(promised_cells) <= PROMISED_MAX);

  // PROMISED CELLS
  // The running total is the request awaiting its response plus the promises not yet counted by
  // the release pipeline. Each counted pushout release retires one promise, and no frame has
  // cells in two promises.
  int unsigned promise_sum;
  int unsigned promise_live;

  always_comb begin
    promise_sum  = promise_awaiting_q ? int'(promise_estimate_q) : 0;
    promise_live = 0;
    for (int unsigned slot = 0; slot < PROMISE_DEPTH; slot++) begin
      if (promise_valid_q[slot]) begin
        promise_sum  += int'(promise_cells_q[slot]);
        promise_live += 1;
      end
    end
  end

  a_promised_cells_sum :
  assert property (@(posedge clk) disable iff (!rst_n) int'(promised_cells) == promise_sum);

  a_promised_cells_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !promise_awaiting_q && promise_live == 0 |-> promised_cells == '0);

  a_counted_release_promised :
  assert property (@(posedge clk) disable iff (!rst_n) pushout_counted |-> promise_live != 0);

  for (genvar first = 0; first < PROMISE_DEPTH; first++) begin : g_promise_once
    a_awaiting_not_promised_twice :
    assert property (@(posedge clk) disable iff (!rst_n)
      promise_awaiting_q && promise_awaiting_multicast_q && promise_estimate_q != '0
          && promise_valid_q[first] && promise_frame_q[first] == promise_awaiting_frame_q
          |-> promise_cells_q[first] == '0);

    for (genvar second = first + 1; second < PROMISE_DEPTH; second++) begin : g_pair
      a_frame_promised_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        promise_valid_q[first] && promise_valid_q[second]
            && promise_frame_q[first] == promise_frame_q[second]
            |-> promise_cells_q[first] == '0 || promise_cells_q[second] == '0);
    end
  end

  // FRAMES IN FLIGHT
  // The engine reads a later cell's charge queue in the column of the cell's class, so a later
  // cell must carry its frame's class, and a first cell never meets an open frame on its port.
  logic [PORT_INDEX_W-1:0] slot_port;
  logic [NUM_PORTS-1:0] frame_open;
  logic [NUM_PORTS-1:0][CLASS_INDEX_W-1:0] frame_class;
  logic slot_fires;

  assign slot_port  = ingress_admission_cell_s1.port[PORT_INDEX_W-1:0];
  assign slot_fires = ingress_admission_valid_s1 && ingress_admission_fire_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= '0;
    end else if (slot_fires) begin
      frame_open[slot_port] <= admission_ingress_write_s1 && !ingress_admission_cell_s1.last;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_fires && ingress_admission_cell_s1.first) begin
      frame_class[slot_port] <= ingress_admission_cell_s1.class_id[CLASS_INDEX_W-1:0];
    end
  end

  a_first_cell_on_closed_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_admission_valid_s1 && ingress_admission_cell_s1.first |-> !frame_open[slot_port]);

  a_later_cell_keeps_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_admission_valid_s1 && !ingress_admission_cell_s1.first && frame_open[slot_port] |->
        ingress_admission_cell_s1.class_id[CLASS_INDEX_W-1:0] == frame_class[slot_port]);

  // NO CUT IN TAIL-DROP MODE
  // A frame is tracked from a written first cell decided with pushout disabled until its last
  // cell or a drop, across RESERVE writes. Tracking of every frame stops while pushout is enabled.
  logic [NUM_PORTS-1:0] tail_drop_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_drop_frame <= '0;
    end else if (csr_pushout_enable) begin
      tail_drop_frame <= '0;
    end else if (ingress_admission_valid_s1 && ingress_admission_fire_s1) begin
      tail_drop_frame[slot_port] <= admission_ingress_write_s1 && !ingress_admission_cell_s1.last &&
          (ingress_admission_cell_s1.first || tail_drop_frame[slot_port]);
    end
  end

  a_tail_drop_no_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_admission_valid_s1 && !ingress_admission_cell_s1.first &&
        !ingress_admission_cell_s1.error && tail_drop_frame[slot_port] && !csr_pushout_enable |->
        admission_ingress_write_s1);

  // The flag that lets an exempt frame write from free follows the same tracking.
  a_tail_mode_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((tail_mode_q ^ tail_drop_frame) & frame_open) == '0);

  // ROOM OF THE CHARGE QUEUE
  // In tail-drop mode a frame that is not exempt never charges reserve owed to exempt frames.
  a_charge_within_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    cell_charged && !charge_exempt && !csr_pushout_enable |->
        int'(used[charge_queue]) + int'(reserved_rest[charge_queue]) <
        int'(csr_reserve[charge_queue]));

  // RAISE
  // While a write's raise is being finished, the running total leaves out the written queue.
  int unsigned raise_sum;

  always_comb begin
    raise_sum = 0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      if (!(raise_pending_q && queue == int'(write_queue_d1))) begin
        raise_sum += int'(queue_raise_q[queue]);
      end
    end
  end

  a_raise_total :
  assert property (@(posedge clk) disable iff (!rst_n) int'(raise_q) == raise_sum);

  // GUARD OF RESERVE WRITES
  // After a RESERVE write in tail-drop mode the guard holds every port with a frame in flight, and
  // it never holds a port whose frame has ended.
  a_guard_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (guard_q & ~frame_open) == '0);

  a_guard_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    tail_write |=> (frame_open & ~guard_q) == '0);

  // PUSHOUT REQUESTS
  // A request is decided from the state of the cycle before it is presented.
  a_pushout_on_positive_key :
  assert property (@(posedge clk) disable iff (!rst_n)
    admission_queue_pushout_valid |-> cycles_out_of_reset >= 1 &&
        admission_queue_pushout_queue[QUEUE_INDEX_W-1:0] == max_past1 &&
        key_past1[admission_queue_pushout_queue[QUEUE_INDEX_W-1:0]] > 0);

  a_pushout_not_protected :
  assert property (@(posedge clk) disable iff (!rst_n)
    admission_queue_pushout_valid |->
        (int'(admission_queue_pushout_queue) % NUM_CLASSES) != PROTECTED_CLASS);

  a_pushout_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    admission_queue_pushout_valid |-> csr_pushout_enable);

  // The queue manager answers every request it sees, and one presented while ready is low as
  // cancelled.
  a_response_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n) queue_admission_response_valid |-> $past(
      admission_queue_pushout_valid
  ));

  // LOOK-AHEAD
  a_prepared_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_admission_valid_s1 |-> prepared_exact)
  else $error("look-ahead values of the slot cell differ from its port's frame state");

  // MAX
  // stable_cycles counts the unchanged cycles before this one, so keys that are also unchanged
  // now have held for stable_cycles + 1 cycles.
  a_max_key_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(admission_csr_max_key) == key_now[admission_csr_max_queue[QUEUE_INDEX_W-1:0]]);

  if (EXACT_VICTIM) begin : g_tree
    a_max_tree_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
      cycles_out_of_reset >= 2 |->
          key_past2[admission_csr_max_queue[QUEUE_INDEX_W-1:0]] == key_largest_past2);
  end else begin : g_tracker
    a_max_staleness :
    assert property (@(posedge clk) disable iff (!rst_n)
      stable_cycles >= NUM_QUEUES - 1 && !keys_changed |->
          key_now[admission_csr_max_queue[QUEUE_INDEX_W-1:0]] == key_largest);
  end

endmodule

bind mlw_admission mlw_admission_checker #(
    .NUM_PORTS   (NUM_PORTS),
    .NUM_CLASSES (NUM_CLASSES),
    .NUM_CELLS   (NUM_CELLS),
    .EXACT_VICTIM(EXACT_VICTIM)
) u_admission_checker (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .ingress_admission_valid_s1    (ingress_admission_valid_s1),
    .ingress_admission_cell_s1     (ingress_admission_cell_s1),
    .ingress_admission_fire_s1     (ingress_admission_fire_s1),
    .admission_ingress_write_s1    (admission_ingress_write_s1),
    .admission_ingress_drop_s1     (admission_ingress_drop_s1),
    .queue_free_entries            (queue_free_entries),
    .queue_frames                  (queue_frames),
    .queue_length                  (queue_length),
    .queue_head                    (queue_head),
    .queue_head_valid              (queue_head_valid),
    .csr_reserve                   (csr_reserve),
    .csr_pushout_enable            (csr_pushout_enable),
    .queue_admission_pushout_ready (queue_admission_pushout_ready),
    .admission_queue_pushout_valid (admission_queue_pushout_valid),
    .admission_queue_pushout_queue (admission_queue_pushout_queue),
    .queue_admission_response_valid(queue_admission_response_valid),
    .queue_admission_response_done (queue_admission_response_done),
    .queue_admission_response_queue(queue_admission_response_queue),
    .queue_egress_response_valid   (queue_egress_response_valid),
    .queue_egress_response_done    (queue_egress_response_done),
    .queue_egress_response_queue   (queue_egress_response_queue),
    .admission_csr_held_cells      (admission_csr_held_cells),
    .admission_csr_held_entries    (admission_csr_held_entries),
    .admission_csr_max_queue       (admission_csr_max_queue),
    .admission_csr_max_key         (admission_csr_max_key),
    .used                          (used),
    .pending                       (u_queues.pending),
    .pending_frames                (pending_frames),
    .total_pending_frames          (u_entries.total_pending_frames),
    .fifo_slots_q                  (u_slot.fifo_slots_q),
    .shared_rest_q                 (u_slot.shared_rest_q),
    .reserved_rest                 (reserved_rest),
    .promised_cells                (promised_cells),
    .pushout_counted               (queue_admission_pushout_counted),
    .promise_awaiting_q            (u_pushout_engine.awaiting_q),
    .promise_estimate_q            (u_pushout_engine.estimate_q),
    .promise_awaiting_multicast_q  (u_pushout_engine.awaiting_multicast_q),
    .promise_awaiting_frame_q      (u_pushout_engine.awaiting_frame_q),
    .promise_valid_q               (u_pushout_engine.promise_valid_q),
    .promise_frame_q               (u_pushout_engine.promise_frame_q),
    .promise_cells_q               (u_pushout_engine.promise_cells_q),
    .held_cells                    (held_cells),
    .held_entries_q                (u_entries.held_entries_q),
    .owed_total_q                  (u_slot.owed_total_q),
    .shortfall_q                   (u_reserve_write.shortfall_q),
    .queue_shortfall_q             (u_reserve_write.queue_shortfall_q),
    .tail_write_d1_q               (u_reserve_write.tail_write_d1_q),
    .write_queue_d1                (write_queue_d1),
    .shortfall_add                 (u_reserve_write.shortfall_add),
    .tail_need                     (u_slot.tail_need),
    .prepared_exact                (u_slot.prepared_exact),
    .tail_write                    (tail_write),
    .guard_q                       (u_reserve_write.guard_q),
    .raise_q                       (u_reserve_write.raise_q),
    .queue_raise_q                 (u_reserve_write.queue_raise_q),
    .raise_pending_q               (u_reserve_write.raise_pending_q),
    .cell_charged                  (cell_charged),
    .charge_exempt                 (u_slot.frame_exempt),
    .charge_queue                  (frame_charge_queue),
    .tail_mode_q                   (u_slot.tail_mode_q)
);
