// Queue manager bench at one size: list model, request generators and per-cycle checks.
module mlw_queue_manager_bench
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned NUM_CELLS = 4096,
    parameter string SIZE_NAME = "full",
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES
) (
    input logic clk
);

  // Egress release to chain output. A pushed-out copy waits in the release FIFO for cycles with
  // no egress release and no pause, and the bound counts only those cycles.
  localparam int EGRESS_FREE_LATENCY = 2;
  localparam int PUSHOUT_FIFO_DEPTH = 4;
  localparam int PUSHOUT_FREE_BOUND = PUSHOUT_FIFO_DEPTH + 3;

  // DUT SIGNALS
  // verilator lint_off SYNCASYNCNET
  logic rst_n;  // also disables the bound checker's assertions
  // verilator lint_on SYNCASYNCNET
  logic replicator_queue_append_valid;
  queue_id_t replicator_queue_append_queue;
  frame_desc_t replicator_queue_append_frame;
  logic egress_queue_dequeue_valid;
  queue_id_t egress_queue_dequeue_queue;
  entry_id_t egress_queue_dequeue_entry;
  logic queue_egress_response_valid;
  logic queue_egress_response_done;
  queue_id_t queue_egress_response_queue;
  frame_desc_t queue_egress_response_frame;
  logic queue_admission_pushout_ready;
  logic admission_queue_pushout_valid;
  queue_id_t admission_queue_pushout_queue;
  logic queue_admission_response_valid;
  logic queue_admission_response_done;
  queue_id_t queue_admission_response_queue;
  frame_desc_t queue_admission_response_frame;
  logic ingress_queue_record_valid_s1;
  cell_id_t ingress_queue_record_frame_s1;
  frame_record_t ingress_queue_record_s1;
  logic egress_queue_release_valid;
  cell_id_t egress_queue_release_frame;
  logic queue_buffer_chain_valid;
  chain_t queue_buffer_chain;
  logic buffer_queue_chain_pause;
  logic queue_admission_free_valid;
  frame_record_t queue_admission_free_record;
  logic queue_admission_pushout_counted;
  count_t [NUM_QUEUES-1:0] csr_reserve;
  count_t [NUM_QUEUES-1:0] queue_frames;
  count_t [NUM_QUEUES-1:0] queue_length;
  entry_desc_t [NUM_QUEUES-1:0] queue_head;
  logic [NUM_QUEUES-1:0] queue_head_valid;
  count_t queue_free_entries;

  mlw_queue_manager #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_CELLS  (NUM_CELLS)
  ) u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .replicator_queue_append_valid (replicator_queue_append_valid),
      .replicator_queue_append_queue (replicator_queue_append_queue),
      .replicator_queue_append_frame (replicator_queue_append_frame),
      .egress_queue_dequeue_valid    (egress_queue_dequeue_valid),
      .egress_queue_dequeue_queue    (egress_queue_dequeue_queue),
      .egress_queue_dequeue_entry    (egress_queue_dequeue_entry),
      .queue_egress_response_valid   (queue_egress_response_valid),
      .queue_egress_response_done    (queue_egress_response_done),
      .queue_egress_response_queue   (queue_egress_response_queue),
      .queue_egress_response_frame   (queue_egress_response_frame),
      .queue_admission_pushout_ready (queue_admission_pushout_ready),
      .admission_queue_pushout_valid (admission_queue_pushout_valid),
      .admission_queue_pushout_queue (admission_queue_pushout_queue),
      .queue_admission_response_valid(queue_admission_response_valid),
      .queue_admission_response_done (queue_admission_response_done),
      .queue_admission_response_queue(queue_admission_response_queue),
      .queue_admission_response_frame(queue_admission_response_frame),
      .ingress_queue_record_valid_s1 (ingress_queue_record_valid_s1),
      .ingress_queue_record_frame_s1 (ingress_queue_record_frame_s1),
      .ingress_queue_record_s1       (ingress_queue_record_s1),
      .egress_queue_release_valid    (egress_queue_release_valid),
      .egress_queue_release_frame    (egress_queue_release_frame),
      .queue_buffer_chain_valid      (queue_buffer_chain_valid),
      .queue_buffer_chain            (queue_buffer_chain),
      .buffer_queue_chain_pause      (buffer_queue_chain_pause),
      .queue_admission_free_valid    (queue_admission_free_valid),
      .queue_admission_free_record   (queue_admission_free_record),
      .queue_admission_pushout_counted  (queue_admission_pushout_counted),
      .csr_reserve                   (csr_reserve),
      .queue_frames                  (queue_frames),
      .queue_length                  (queue_length),
      .queue_head                    (queue_head),
      .queue_head_valid              (queue_head_valid),
      .queue_free_entries            (queue_free_entries)
  );

  // MODEL TYPES
  typedef struct {
    frame_desc_t frame;
    int entry;  // -1 until the copy is seen at the head
    longint appended;
  } copy_t;

  typedef struct {
    bit live;
    frame_record_t record;
    int released;
    int pushed_out;
    longint due;  // cycle of the last release, -1 before
    int free_cycles;  // cycles since then with the release pipeline free for pushed-out copies
    bit last_by_pushout;  // source of the last release through the pipeline
  } frame_t;

  typedef struct {
    int queue;
    frame_desc_t frame;
    longint earliest;
  } append_t;

  typedef struct {
    int frame;
    longint earliest;
  } release_t;

  typedef struct {
    bit append;
    int append_queue;
    frame_desc_t append_frame;
    bit dequeue;
    int dequeue_queue;
    entry_id_t dequeue_entry;
    bit pushout;
    int pushout_queue;
    bit record;
    int record_frame;
    frame_record_t record_data;
    bit egress_release;
    int release_frame;
    bit pause;
  } request_t;

  typedef struct {
    bit valid;
    bit done;
    int queue;
    frame_desc_t frame;
  } response_t;

  // MODEL STATE
  copy_t lists[NUM_QUEUES][$];
  int list_cells[NUM_QUEUES];
  int copies_queued;
  frame_t frames[NUM_CELLS];
  int frames_live;
  bit entry_known[NUM_CELLS];
  longint entry_removed[NUM_CELLS];
  append_t pending[$];
  release_t release_plan[$];
  int due_frames[$];
  int pushout_waiting[$];  // pushed-out frames in the release FIFO
  int promises[$];  // unicast frames pushed out and not yet freed
  int counted_order[$];  // every done pushout until the pipeline counts its release
  int cover_counted_kept;
  int reserve[NUM_QUEUES];
  bit removed_last[NUM_QUEUES];
  bit removed_now[NUM_QUEUES];
  longint now;
  longint cycle_limit;
  string test_name;
  bit selected;
  bit running;
  request_t cycle_request;
  event cycle_done;

  // OBSERVED HEADS
  bit seen_valid[NUM_QUEUES];
  int seen_entry[NUM_QUEUES];
  bit seen_valid_last[NUM_QUEUES];
  int seen_entry_last[NUM_QUEUES];
  bit ready_last;
  int quiet_cycles;

  // EXPECTED RESPONSES
  response_t expect_dequeue;
  response_t expect_pushout;

  // ACTIVE QUEUES OF THE RANDOM TEST
  int active_ports[$];
  int active_classes[$];
  int active_queues[$];

  // COVERAGE COUNTS
  int cover_dequeue_beats_pushout;
  int cover_append_as_last_leaves;
  int cover_stale_cancel;
  int cover_back_to_back;
  int cover_pushout_back_to_back;
  int cover_two_frees;
  int cover_reserve_cancel;
  int cover_protected_cancel;
  int cover_not_ready_cancel;
  int cover_last_by_egress;
  int cover_last_by_pushout;
  int cover_release_same_cycle;
  int cover_release_next_cycle;
  int cover_frame_reuse;
  int cover_chains;
  int cover_stash_spill;
  int cover_stash_fill;
  int cover_marked_unicast;
  int cover_marked_multicast;
  int cover_same_size_passed;
  int last_release_frame;
  longint last_release_cycle;

  // RESULT
  function automatic void fail(string reason);
    $display("RESULT %s FAIL %s (cycle %0d)", test_name, reason, now);
    $fatal(1, "%s", reason);
  endfunction

  function automatic bit is_protected(int queue);
    return (queue % NUM_CLASSES) == (NUM_CLASSES - 1);
  endfunction

  function automatic int random_below(int limit);
    return (limit <= 1) ? 0 : int'($urandom_range(limit - 1, 0));
  endfunction

  // MODEL RESET
  function automatic void model_reset();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      lists[queue].delete();
      list_cells[queue] = 0;
      removed_last[queue] = 0;
      removed_now[queue] = 0;
      seen_valid[queue] = 0;
      seen_valid_last[queue] = 0;
      seen_entry[queue] = -1;
      seen_entry_last[queue] = -1;
    end
    for (int index = 0; index < NUM_CELLS; index++) begin
      frames[index].live = 0;
      frames[index].record = '0;
      frames[index].due = -1;
      entry_known[index] = 0;
      entry_removed[index] = -1;
    end
    copies_queued = 0;
    frames_live   = 0;
    pending.delete();
    release_plan.delete();
    due_frames.delete();
    pushout_waiting.delete();
    promises.delete();
    counted_order.delete();
    expect_dequeue = '{valid: 0, done: 0, queue: 0, frame: '0};
    expect_pushout = '{valid: 0, done: 0, queue: 0, frame: '0};
    ready_last = 0;
    quiet_cycles = 0;
    last_release_frame = -1;
  endfunction

  function automatic void drive_idle();
    replicator_queue_append_valid = 0;
    replicator_queue_append_queue = '0;
    replicator_queue_append_frame = '0;
    egress_queue_dequeue_valid = 0;
    egress_queue_dequeue_queue = '0;
    egress_queue_dequeue_entry = '0;
    admission_queue_pushout_valid = 0;
    admission_queue_pushout_queue = '0;
    ingress_queue_record_valid_s1 = 0;
    ingress_queue_record_frame_s1 = '0;
    ingress_queue_record_s1 = '0;
    egress_queue_release_valid = 0;
    egress_queue_release_frame = '0;
    buffer_queue_chain_pause = 0;
  endfunction

  function automatic void drive_reserve();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      csr_reserve[queue] = count_t'(reserve[queue]);
    end
  endfunction

  // RESET OF THE UNIT
  // Taken asynchronously in the middle of a cycle and released just after an edge, so the next
  // request is presented in the first cycle out of reset.
  task automatic apply_reset(int cycles);
    running = 0;
    #1;
    rst_n = 0;
    drive_idle();
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1;
    model_reset();
    running = 1;
  endtask

  // CHECKS OF ONE CLOCK EDGE
  function automatic void check_response(string port, response_t expected, logic valid, logic done,
                                         queue_id_t queue, frame_desc_t frame);
    if (valid !== expected.valid)
      fail($sformatf("%s response valid %b, expected %b", port, valid, expected.valid));
    if (!expected.valid) return;
    if (done !== expected.done) begin
      fail($sformatf(
           "%s of queue %0d: done %b, expected %b", port, expected.queue, done, expected.done));
    end
    if (int'(queue) != expected.queue) fail($sformatf("%s response names queue %0d", port, queue));
    if (expected.done && frame !== expected.frame) begin
      fail($sformatf(
           "%s of queue %0d returned frame %0d, expected %0d",
           port,
           expected.queue,
           frame.frame,
           expected.frame.frame
           ));
    end
  endfunction

  function automatic void check_chains();
    if (queue_buffer_chain_valid !== queue_admission_free_valid) begin
      fail("chain and free record not together");
    end
    if (queue_buffer_chain_valid === 1'b1) begin
      int frame;
      frame = int'(queue_buffer_chain.head);
      if (frame >= NUM_CELLS || !frames[frame].live)
        fail($sformatf("chain of frame %0d not in use", frame));
      if (frames[frame].due < 0) begin
        fail($sformatf(
             "frame %0d freed after %0d of %0d releases",
             frame,
             frames[frame].released,
             frames[frame].record.planned
             ));
      end
      if (frames[frame].due >= now)
        fail($sformatf("frame %0d freed before its last release", frame));
      if (frames[frame].pushed_out == 0 && now - frames[frame].due != longint'(EGRESS_FREE_LATENCY)) begin
        fail($sformatf(
             "frame %0d freed %0d cycles after its last egress release",
             frame,
             now - frames[frame].due
             ));
      end
      if (queue_buffer_chain.tail !== frames[frame].record.tail
          || queue_buffer_chain.cells !== frames[frame].record.cells) begin
        fail($sformatf("chain of frame %0d differs from its record", frame));
      end
      if (queue_admission_free_record !== frames[frame].record) begin
        fail($sformatf("free record of frame %0d differs from its record", frame));
      end
      check_mark(frame);
      frames[frame].live = 0;
      frames_live--;
      cover_chains++;
      foreach (due_frames[index]) begin
        if (due_frames[index] == frame) begin
          due_frames.delete(index);
          break;
        end
      end
    end
    foreach (due_frames[index]) begin
      int frame;
      frame = due_frames[index];
      if (frames[frame].pushed_out == 0 && now - frames[frame].due > longint'(EGRESS_FREE_LATENCY)) begin
        fail($sformatf(
             "frame %0d not freed %0d cycles after its last release", frame, EGRESS_FREE_LATENCY));
      end
      if (frames[frame].free_cycles > PUSHOUT_FREE_BOUND) begin
        fail($sformatf(
             "frame %0d not freed after %0d free release cycles", frame, PUSHOUT_FREE_BOUND));
      end
    end
  endfunction

  // The mark follows the release that completed the frame in the pipeline. A marked unicast free
  // must be the oldest unicast pushout still waiting for its cells.
  function automatic void check_mark(int frame);
    bit unicast;
    unicast = (frames[frame].record.planned == copies_t'(1));
    if (queue_admission_pushout_counted !== frames[frame].last_by_pushout) begin
      fail($sformatf(
           "free of frame %0d marked %b, its last release came from the %s",
           frame,
           queue_admission_pushout_counted,
           frames[frame].last_by_pushout ? "pushout port" : "egress"
           ));
    end
    if (!unicast) begin
      if (frames[frame].last_by_pushout) cover_marked_multicast++;
      return;
    end
    if (frames[frame].last_by_pushout) begin
      if (promises.size() == 0 || promises[0] != frame) begin
        fail($sformatf("marked free of frame %0d is not the oldest unicast pushout", frame));
      end
      void'(promises.pop_front());
      cover_marked_unicast++;
    end else if (promises.size() != 0
                 && frames[promises[0]].record.cells == frames[frame].record.cells) begin
      cover_same_size_passed++;
    end
  endfunction

  function automatic void check_state();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (int'(queue_frames[queue]) != lists[queue].size()) begin
        fail($sformatf(
             "queue %0d frames %0d, expected %0d", queue, queue_frames[queue], lists[queue].size()
             ));
      end
      if (int'(queue_length[queue]) != list_cells[queue]) begin
        fail($sformatf(
             "queue %0d length %0d, expected %0d", queue, queue_length[queue], list_cells[queue]));
      end
      if (lists[queue].size() == 0) begin
        if (queue_head_valid[queue] !== 1'b0)
          fail($sformatf("empty queue %0d has a valid head", queue));
      end else if (queue_head_valid[queue] !== 1'b1) begin
        fail($sformatf(
             "queue %0d holds %0d copies and its head is not valid", queue, lists[queue].size()));
      end else begin
        int entry;
        entry = int'(queue_head[queue].entry);
        if (queue_head[queue].frame !== lists[queue][0].frame) begin
          fail($sformatf(
               "queue %0d head shows frame %0d, expected %0d",
               queue,
               queue_head[queue].frame.frame,
               lists[queue][0].frame.frame
               ));
        end
        if (lists[queue][0].entry < 0) begin
          if (entry >= NUM_CELLS || entry_known[entry]) begin
            fail($sformatf("queue %0d head entry %0d already holds another copy", queue, entry));
          end
          lists[queue][0].entry = entry;
          entry_known[entry] = 1;
        end else if (lists[queue][0].entry != entry) begin
          fail($sformatf(
               "queue %0d head entry changed from %0d to %0d", queue, lists[queue][0].entry, entry
               ));
        end
      end
      seen_valid_last[queue] = seen_valid[queue];
      seen_entry_last[queue] = seen_entry[queue];
      seen_valid[queue] = (queue_head_valid[queue] === 1'b1);
      seen_entry[queue] = int'(queue_head[queue].entry);
    end
    if (int'(queue_free_entries) != NUM_CELLS - copies_queued) begin
      fail($sformatf("free entries %0d, expected %0d", queue_free_entries, NUM_CELLS - copies_queued
           ));
    end
  endfunction

  // An entry id differs from the unseen head when its copy was alive together with the head.
  function automatic bit known_other(int entry, copy_t head);
    if (entry < 0 || entry >= NUM_CELLS) return 1;
    if (entry_known[entry]) return 1;
    return entry_removed[entry] > head.appended;
  endfunction

  // MODEL OF ONE CYCLE
  function automatic void model_cycle(request_t request);
    bit ready;
    bit dequeue_done;
    bit pushout_done;
    int dequeue_queue;
    int pushout_queue;

    ready = (queue_admission_pushout_ready === 1'b1);
    if (request.pause && ready) fail("pushout ready while the chain FIFO pauses it");
    if (quiet_cycles >= PUSHOUT_FIFO_DEPTH + 2 && !request.pause && !ready) begin
      fail("pushout port not ready after the release FIFO drained");
    end

    // dequeue
    dequeue_done   = 0;
    dequeue_queue  = request.dequeue_queue;
    expect_dequeue = '{valid: request.dequeue, done: 0, queue: dequeue_queue, frame: '0};
    if (request.dequeue && lists[dequeue_queue].size() != 0) begin
      copy_t head;
      head = lists[dequeue_queue][0];
      if (head.entry >= 0) begin
        dequeue_done = (head.entry == int'(request.dequeue_entry));
      end else if (!known_other(int'(request.dequeue_entry), head)) begin
        fail("bench generated an undecidable dequeue request");
      end
      if (!dequeue_done) cover_stale_cancel++;
      expect_dequeue.done  = dequeue_done;
      expect_dequeue.frame = head.frame;
    end

    // pushout
    pushout_done   = 0;
    pushout_queue  = request.pushout_queue;
    expect_pushout = '{valid: request.pushout, done: 0, queue: pushout_queue, frame: '0};
    if (request.pushout) begin
      if (!ready) begin
        cover_not_ready_cancel++;
      end else if (lists[pushout_queue].size() != 0) begin
        if (is_protected(pushout_queue)) begin
          cover_protected_cancel++;
        end else if (dequeue_done && dequeue_queue == pushout_queue) begin
          cover_dequeue_beats_pushout++;
        end else if (list_cells[pushout_queue] - int'(lists[pushout_queue][0].frame.cells)
                     < reserve[pushout_queue]) begin
          cover_reserve_cancel++;
        end else begin
          pushout_done = 1;
        end
        expect_pushout.frame = lists[pushout_queue][0].frame;
      end
      expect_pushout.done = pushout_done;
    end

    // coverage of meetings
    if (dequeue_done && pushout_done) cover_two_frees++;
    if (request.append && lists[request.append_queue].size() == 1
        && ((dequeue_done && dequeue_queue == request.append_queue)
            || (pushout_done && pushout_queue == request.append_queue))) begin
      cover_append_as_last_leaves++;
    end
    if ((dequeue_done && removed_last[dequeue_queue])
        || (pushout_done && removed_last[pushout_queue])) begin
      cover_back_to_back++;
    end
    if (pushout_done && removed_last[pushout_queue] && lists[pushout_queue].size() > 1) begin
      cover_pushout_back_to_back++;
    end

    // removals, then the append
    foreach (removed_now[queue]) removed_now[queue] = 0;
    if (dequeue_done) begin
      copy_t copy;
      copy = remove_head(dequeue_queue);
      release_plan.push_back('{frame: int'(copy.frame.frame), earliest: now + 1});
    end
    if (pushout_done) begin
      copy_t copy;
      copy = remove_head(pushout_queue);
      frames[int'(copy.frame.frame)].pushed_out++;
      count_release(int'(copy.frame.frame), 0);
      pushout_waiting.push_back(int'(copy.frame.frame));
      if (!copy.frame.multicast) promises.push_back(int'(copy.frame.frame));
      counted_order.push_back(int'(copy.frame.frame));
    end
    if (request.append) begin
      lists[request.append_queue].push_back('{frame: request.append_frame, entry: -1,
                                            appended: now});
      list_cells[request.append_queue] += int'(request.append_frame.cells);
      copies_queued++;
    end
    removed_last = removed_now;

    // releases and records
    // An egress release enters the pipeline at once. A pushed-out copy waits from the next cycle
    // for one with no egress release and no pause.
    if (request.egress_release) begin
      count_release(request.release_frame, 1);
      frames[request.release_frame].last_by_pushout = 0;
    end else if (!request.pause && pushout_waiting.size() > (pushout_done ? 1 : 0)) begin
      frames[pushout_waiting.pop_front()].last_by_pushout = 1;
    end
    if (request.record) begin
      frame_t frame;
      frame.live = 1;
      frame.record = request.record_data;
      frame.released = 0;
      frame.pushed_out = 0;
      frame.due = -1;
      frame.last_by_pushout = 0;
      frames[request.record_frame] = frame;
      frames_live++;
    end

    if (!request.pause && !request.egress_release) begin
      foreach (due_frames[index]) frames[due_frames[index]].free_cycles++;
    end
    if (!request.pause && !request.egress_release && !(request.pushout && ready)) begin
      quiet_cycles++;
    end else begin
      quiet_cycles = 0;
    end
    ready_last = ready;
  endfunction

  function automatic copy_t remove_head(int queue);
    copy_t copy;
    if (queue < 0 || queue >= NUM_QUEUES) fail($sformatf("removal from queue %0d", queue));
    copy = lists[queue].pop_front();
    list_cells[queue] -= int'(copy.frame.cells);
    copies_queued--;
    if (copy.entry >= 0) begin
      entry_known[copy.entry]   = 0;
      entry_removed[copy.entry] = now;
    end
    removed_now[queue] = 1;
    return copy;
  endfunction

  function automatic void count_release(int frame, bit by_egress);
    if (!frames[frame].live || frames[frame].released >= int'(frames[frame].record.planned)) begin
      fail($sformatf("bench released frame %0d once too often", frame));
    end
    if (last_release_frame == frame && last_release_cycle == now) cover_release_same_cycle++;
    if (last_release_frame == frame && last_release_cycle == now - 1) cover_release_next_cycle++;
    last_release_frame = frame;
    last_release_cycle = now;
    frames[frame].released++;
    if (frames[frame].released == int'(frames[frame].record.planned)) begin
      frames[frame].due = now;
      frames[frame].free_cycles = 0;
      due_frames.push_back(frame);
      if (frames[frame].record.planned > 1) begin
        if (by_egress) cover_last_by_egress++;
        else cover_last_by_pushout++;
      end
    end
  endfunction

  function automatic void drive_request(request_t request);
    replicator_queue_append_valid = request.append;
    replicator_queue_append_queue = queue_id_t'(request.append_queue);
    replicator_queue_append_frame = request.append_frame;
    egress_queue_dequeue_valid = request.dequeue;
    egress_queue_dequeue_queue = queue_id_t'(request.dequeue_queue);
    egress_queue_dequeue_entry = request.dequeue_entry;
    admission_queue_pushout_valid = request.pushout;
    admission_queue_pushout_queue = queue_id_t'(request.pushout_queue);
    ingress_queue_record_valid_s1 = request.record;
    ingress_queue_record_frame_s1 = cell_id_t'(request.record_frame);
    ingress_queue_record_s1 = request.record_data;
    egress_queue_release_valid = request.egress_release;
    egress_queue_release_frame = cell_id_t'(request.release_frame);
    buffer_queue_chain_pause = request.pause;
    drive_reserve();
  endfunction

  // ONE CYCLE
  // Checks, drive and model run in this one process, so the sequences only hand over requests.
  always @(posedge clk) begin
    #2;
    if (running) bench_cycle();
  end

  task automatic bench_cycle();
    now++;
    if (now > cycle_limit) fail("watchdog: cycle limit reached");
    check_edge();
    // entry pool stash traffic, read from the design for coverage only
    if (u_dut.u_entry_pool.stash_spill === 1'b1) cover_stash_spill++;
    if (u_dut.u_entry_pool.stash_fill === 1'b1) cover_stash_fill++;
    drive_request(cycle_request);
    #1;
    model_cycle(cycle_request);
    ->cycle_done;
  endtask

  task automatic run_cycle(request_t request);
    cycle_request = request;
    @(cycle_done);
  endtask

  function automatic void check_edge();
    check_response("dequeue", expect_dequeue, queue_egress_response_valid,
                   queue_egress_response_done, queue_egress_response_queue,
                   queue_egress_response_frame);
    check_response("pushout", expect_pushout, queue_admission_response_valid,
                   queue_admission_response_done, queue_admission_response_queue,
                   queue_admission_response_frame);
    check_chains();
    check_counted();
    check_state();
  endfunction

  // PUSHOUT RELEASES COUNTED
  // The pushout mark rises once for every done pushout, in order. It comes with the free of the
  // frame when that release was the last, and alone otherwise.
  function automatic void check_counted();
    int frame;
    if (queue_admission_pushout_counted !== 1'b1) return;
    if (counted_order.size() == 0) begin
      fail("pushout release counted with no done pushout waiting");
      return;
    end
    frame = counted_order.pop_front();
    if (queue_admission_free_valid === 1'b1) begin
      if (int'(queue_buffer_chain.head) != frame) begin
        fail($sformatf("pushout release of frame %0d counted with the free of frame %0d", frame,
                       int'(queue_buffer_chain.head)));
      end
    end else begin
      cover_counted_kept++;
      if (!frames[frame].live) fail($sformatf("frame %0d counted as kept but not in use", frame));
    end
  endfunction

  // REQUEST BUILDERS
  function automatic request_t idle_request();
    request_t request;
    request = '{default: 0};
    request.append_frame = '0;
    request.dequeue_entry = '0;
    request.record_data = '0;
    return request;
  endfunction

  function automatic int free_frame_id();
    if (frames_live >= NUM_CELLS) return -1;
    for (int attempt = 0; attempt < 64; attempt++) begin
      int frame;
      frame = random_below(NUM_CELLS);
      if (!frames[frame].live) return frame;
    end
    for (int frame = 0; frame < NUM_CELLS; frame++) begin
      if (!frames[frame].live) return frame;
    end
    return -1;
  endfunction

  // Adds a frame record to the request and queues its copies for appending from the next cycle.
  function automatic bit add_frame(inout request_t request, input int queues[$], input int cells);
    int frame;
    frame_desc_t desc;
    frame = free_frame_id();
    if (frame < 0) return 0;
    if (copies_queued + pending.size() + queues.size() > NUM_CELLS) return 0;
    if (frames[frame].record.planned != 0) cover_frame_reuse++;
    desc.frame = cell_id_t'(frame);
    desc.cells = frame_cells_t'(cells);
    desc.bytes = frame_bytes_t'((cells - 1) * CELL_BYTES + 1 + random_below(CELL_BYTES));
    desc.multicast = (queues.size() > 1);
    request.record = 1;
    request.record_frame = frame;
    request.record_data.tail = cell_id_t'(random_below(NUM_CELLS));
    request.record_data.cells = frame_cells_t'(cells);
    request.record_data.planned = copies_t'(queues.size());
    request.record_data.charge.target = queue_id_t'(queues[0]);
    request.record_data.charge.cells = frame_cells_t'(random_below(cells + 1));
    foreach (queues[index]) begin
      pending.push_back('{queue: queues[index], frame: desc, earliest: now + 2});
    end
    return 1;
  endfunction

  function automatic bit add_append(inout request_t request);
    if (pending.size() == 0 || pending[0].earliest > now + 1) return 0;
    request.append = 1;
    request.append_queue = pending[0].queue;
    request.append_frame = pending[0].frame;
    pending.delete(0);
    return 1;
  endfunction

  function automatic bit add_release(inout request_t request);
    foreach (release_plan[index]) begin
      if (release_plan[index].earliest <= now + 1) begin
        request.egress_release = 1;
        request.release_frame  = release_plan[index].frame;
        release_plan.delete(index);
        return 1;
      end
    end
    return 0;
  endfunction

  // Dequeue of the head seen at the last edge, as the egress would present it.
  function automatic bit add_dequeue(inout request_t request, input int queue);
    if (!seen_valid[queue]) return 0;
    request.dequeue = 1;
    request.dequeue_queue = queue;
    request.dequeue_entry = entry_id_t'(seen_entry[queue]);
    return 1;
  endfunction

  function automatic void add_pushout(inout request_t request, input int queue);
    request.pushout = 1;
    request.pushout_queue = queue;
  endfunction

  // Picks a dequeue entry the model can decide: the current head, an older head, or any id.
  function automatic void add_random_dequeue(inout request_t request, input int queue);
    int entry;
    int choice;
    choice = random_below(10);
    if (choice < 4 && seen_valid[queue]) entry = seen_entry[queue];
    else if (choice < 8 && seen_valid_last[queue]) entry = seen_entry_last[queue];
    else if (choice < 9) entry = seen_entry_last[queue];
    else entry = random_below(NUM_CELLS);
    if (entry < 0) entry = random_below(NUM_CELLS);
    if (lists[queue].size() != 0 && lists[queue][0].entry < 0 && !known_other(
            entry, lists[queue][0]
        )) begin
      return;
    end
    request.dequeue = 1;
    request.dequeue_queue = queue;
    request.dequeue_entry = entry_id_t'(entry);
  endfunction

  task automatic idle_cycles(int cycles);
    repeat (cycles) run_cycle(idle_request());
  endtask

  // Empties every queue by dequeues and releases every copy, then waits for the chains.
  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < PUSHOUT_FREE_BOUND) begin
      request_t request;
      bit busy;
      request = idle_request();
      void'(add_append(request));
      for (int offset = 0; offset < NUM_QUEUES; offset++) begin
        int queue;
        queue = (int'(now % longint'(NUM_QUEUES)) + offset) % NUM_QUEUES;
        if (add_dequeue(request, queue)) break;
      end
      void'(add_release(request));
      run_cycle(request);
      busy = (copies_queued != 0) || (pending.size() != 0) || (release_plan.size() != 0)
          || (due_frames.size() != 0);
      quiet = busy ? 0 : quiet + 1;
    end
    if (frames_live != 0) fail($sformatf("%0d frames never freed", frames_live));
  endtask

  // RANDOM TRAFFIC
  function automatic void choose_active_queues();
    int port;
    active_ports.delete();
    active_classes.delete();
    active_queues.delete();
    while (active_ports.size() < 3 && active_ports.size() < NUM_PORTS) begin
      port = (active_ports.size() == 0 && random_below(2) == 0) ? NUM_PORTS - 1 :
          random_below(NUM_PORTS);
      if (!(port inside {active_ports})) active_ports.push_back(port);
    end
    active_classes.push_back(0);
    active_classes.push_back(NUM_CLASSES - 1);
    if (NUM_CLASSES > 2) active_classes.push_back(1 + random_below(NUM_CLASSES - 2));
    foreach (active_ports[port_index]) begin
      foreach (active_classes[class_index]) begin
        active_queues.push_back(
            active_ports[port_index] * NUM_CLASSES + active_classes[class_index]);
      end
    end
  endfunction

  function automatic void randomize_reserves();
    foreach (reserve[queue]) reserve[queue] = 0;
    foreach (active_queues[index]) begin
      if (random_below(2) == 1) reserve[active_queues[index]] = 1 + random_below(6);
    end
  endfunction

  task automatic random_traffic(longint cycles, bit with_reset);
    int frame_chance;
    int dequeue_chance;
    int pushout_chance;
    int pause_left;
    longint reset_cycle;
    longint stop;
    stop = now + cycles;
    reset_cycle = with_reset ? now + cycles / 2 : -1;
    pause_left = 0;
    frame_chance = 40;
    dequeue_chance = 50;
    pushout_chance = 40;
    while (now < stop) begin
      request_t request;
      int hot;
      request = idle_request();

      // phases
      if (now % 400 == 0) begin
        frame_chance   = 20 + random_below(50);
        dequeue_chance = 20 + random_below(70);
        pushout_chance = 10 + random_below(70);
      end
      if (now % 300 == 0) randomize_reserves();
      if (now == reset_cycle) begin
        apply_reset(3);
        // first cycle after reset
        request = idle_request();
        void'(add_frame(request, '{active_queues[0]}, 1));
        run_cycle(request);
        request = idle_request();
        void'(add_append(request));
        void'(add_dequeue(request, active_queues[0]));
        add_pushout(request, active_queues[0]);
        run_cycle(request);
        continue;
      end

      // chain FIFO pause
      if (pause_left > 0) begin
        pause_left--;
        request.pause = 1;
      end else if (random_below(100) < 2) begin
        pause_left = 1 + random_below(8);
      end

      // new frame
      if (pending.size() < 6 && random_below(100) < frame_chance) begin
        int queues[$];
        int class_id;
        int cells;
        class_id = active_classes[random_below(active_classes.size())];
        foreach (active_ports[index]) begin
          if (queues.size() == 0 || random_below(100) < 25) begin
            queues.push_back(active_ports[index] * NUM_CLASSES + class_id);
          end
        end
        if (queues.size() > 1) queues.shuffle();
        cells = (random_below(8) == 0) ? 1 + random_below(MAX_FRAME_CELLS) : 1 + random_below(4);
        void'(add_frame(request, queues, cells));
      end

      // append
      if (random_below(100) < 85) void'(add_append(request));

      // removals aimed at the appended queue to make them meet
      hot = request.append ? request.append_queue :
          active_queues[random_below(active_queues.size())];
      if (random_below(100) < dequeue_chance) begin
        add_random_dequeue(request, (random_below(2) == 0) ? hot : active_queues[random_below(
                           active_queues.size())]);
      end
      if (random_below(100) < pushout_chance) begin
        if (ready_last || random_below(4) == 0) begin
          add_pushout(request, (random_below(3) != 0) ? hot : active_queues[random_below(
                      active_queues.size())]);
        end
      end

      // egress release
      if (random_below(100) < 70) void'(add_release(request));
      run_cycle(request);
    end
  endtask

  // DIRECTED SEQUENCES
  // Queue of port p and class c.
  function automatic int queue_of(int port, int class_id);
    return port * NUM_CLASSES + class_id;
  endfunction

  // Records one frame with copies for the given queues and appends every copy.
  task automatic enqueue_frame(int queues[$], int cells);
    request_t request;
    request = idle_request();
    if (!add_frame(request, queues, cells)) fail("bench could not record a frame");
    run_cycle(request);
    while (pending.size() != 0) begin
      request = idle_request();
      void'(add_append(request));
      run_cycle(request);
    end
  endtask

  function automatic void expect_count(string what, int count, int minimum);
    if (count < minimum)
      fail($sformatf("%s seen %0d times, expected at least %0d", what, count, minimum));
  endfunction

  task automatic directed_meetings();
    int queue;
    int other;
    entry_id_t stale_entry;
    request_t request;
    queue = queue_of(NUM_PORTS - 1, 0);
    other = queue_of(0, 0);
    foreach (reserve[index]) reserve[index] = 0;

    // append while the only copy leaves by dequeue, then by pushout
    for (int by_pushout = 0; by_pushout < 2; by_pushout++) begin
      enqueue_frame('{queue}, 2);
      request = idle_request();
      void'(add_frame(request, '{queue}, 3));
      run_cycle(request);
      request = idle_request();
      void'(add_append(request));
      if (by_pushout == 1) add_pushout(request, queue);
      else void'(add_dequeue(request, queue));
      run_cycle(request);
      idle_cycles(2);
      if (lists[queue].size() != 1) fail("append as the last copy leaves lost the queue");
      drain();
    end

    // dequeue and pushout of one queue in one cycle, one copy and three copies
    for (int copies = 1; copies <= 3; copies += 2) begin
      repeat (copies) enqueue_frame('{queue}, 1);
      idle_cycles(1);
      request = idle_request();
      void'(add_dequeue(request, queue));
      add_pushout(request, queue);
      run_cycle(request);
      drain();
    end

    // pushouts every cycle on one queue, past its end
    repeat (5) enqueue_frame('{queue}, 2);
    repeat (7) begin
      request = idle_request();
      add_pushout(request, queue);
      run_cycle(request);
    end
    drain();

    // pushouts every cycle down to the reserve
    repeat (6) enqueue_frame('{queue}, 2);
    reserve[queue] = 5;
    repeat (6) begin
      request = idle_request();
      add_pushout(request, queue);
      run_cycle(request);
    end
    if (list_cells[queue] < 5) fail("pushouts went below the reserve");
    reserve[queue] = 0;
    drain();

    // dequeue then pushout, then a stale dequeue of the removed head
    repeat (4) enqueue_frame('{queue}, 1);
    idle_cycles(1);
    request = idle_request();
    void'(add_dequeue(request, queue));
    run_cycle(request);
    stale_entry = request.dequeue_entry;
    request = idle_request();
    add_pushout(request, queue);
    run_cycle(request);
    request = idle_request();
    request.dequeue = 1;
    request.dequeue_queue = queue;
    request.dequeue_entry = stale_entry;
    run_cycle(request);
    idle_cycles(1);
    request = idle_request();
    void'(add_dequeue(request, queue));
    run_cycle(request);
    drain();

    // pushout, then a dequeue of the pushed-out head in the next cycle
    repeat (3) enqueue_frame('{queue}, 1);
    idle_cycles(1);
    stale_entry = entry_id_t'(seen_entry[queue]);
    request = idle_request();
    add_pushout(request, queue);
    run_cycle(request);
    request = idle_request();
    request.dequeue = 1;
    request.dequeue_queue = queue;
    request.dequeue_entry = stale_entry;
    run_cycle(request);
    drain();

    // the protected class is never pushed out
    enqueue_frame('{queue_of(0, NUM_CLASSES - 1)}, 1);
    request = idle_request();
    add_pushout(request, queue_of(0, NUM_CLASSES - 1));
    run_cycle(request);
    drain();

    // two frees in one cycle on different queues, with an append to a third
    enqueue_frame('{queue}, 1);
    enqueue_frame('{other}, 1);
    request = idle_request();
    void'(add_frame(request, '{queue_of(1, 0)}, 1));
    run_cycle(request);
    request = idle_request();
    void'(add_dequeue(request, queue));
    add_pushout(request, other);
    void'(add_append(request));
    run_cycle(request);
    drain();
  endtask

  // Releases of one multicast frame by the egress and by pushout in each order.
  task automatic directed_release_orders();
    int queues[$];
    request_t request;
    foreach (reserve[index]) reserve[index] = 0;
    for (int port = 0; port < 3; port++) queues.push_back(queue_of(port, 0));

    for (int order = 0; order < 6; order++) begin
      enqueue_frame(queues, 2);
      idle_cycles(1);
      case (order)
        0: begin
          // three dequeues, then egress releases on consecutive cycles
          foreach (queues[index]) begin
            request = idle_request();
            void'(add_dequeue(request, queues[index]));
            run_cycle(request);
          end
          repeat (4) begin
            request = idle_request();
            void'(add_release(request));
            run_cycle(request);
          end
        end
        1: begin
          // pushout first, egress last
          request = idle_request();
          add_pushout(request, queues[0]);
          void'(add_dequeue(request, queues[1]));
          run_cycle(request);
          request = idle_request();
          void'(add_dequeue(request, queues[2]));
          run_cycle(request);
          idle_cycles(3);
          repeat (3) begin
            request = idle_request();
            void'(add_release(request));
            run_cycle(request);
          end
        end
        2: begin
          // egress first, pushout last
          request = idle_request();
          void'(add_dequeue(request, queues[0]));
          run_cycle(request);
          request = idle_request();
          void'(add_dequeue(request, queues[1]));
          run_cycle(request);
          repeat (3) begin
            request = idle_request();
            void'(add_release(request));
            run_cycle(request);
          end
          request = idle_request();
          add_pushout(request, queues[2]);
          run_cycle(request);
        end
        3: begin
          // egress release and pushout of one frame in one cycle, then a pushout next cycle
          request = idle_request();
          void'(add_dequeue(request, queues[0]));
          run_cycle(request);
          request = idle_request();
          void'(add_release(request));
          add_pushout(request, queues[1]);
          run_cycle(request);
          request = idle_request();
          add_pushout(request, queues[2]);
          run_cycle(request);
        end
        4: begin
          // pushouts on consecutive cycles from three queues
          foreach (queues[index]) begin
            request = idle_request();
            add_pushout(request, queues[index]);
            run_cycle(request);
          end
        end
        default: begin
          // pushout and egress release of one frame in one cycle, then the last by egress
          request = idle_request();
          void'(add_dequeue(request, queues[0]));
          run_cycle(request);
          request = idle_request();
          void'(add_dequeue(request, queues[1]));
          run_cycle(request);
          request = idle_request();
          void'(add_release(request));
          add_pushout(request, queues[2]);
          run_cycle(request);
          request = idle_request();
          void'(add_release(request));
          run_cycle(request);
        end
      endcase
      drain();
    end
  endtask

  // One egress release per cycle, sustained, including releases of one frame back to back.
  task automatic directed_release_rate();
    int queues[$];
    request_t request;
    int total;
    int queue_count;
    int phase;
    foreach (reserve[index]) reserve[index] = 0;
    for (int port = 0; port < NUM_PORTS && port < 4; port++) queues.push_back(queue_of(port, 0));
    total = (NUM_CELLS < 64) ? NUM_CELLS / 2 : 48;
    queue_count = queues.size();

    // unicast frames, then one broadcast frame to the same queues
    for (int index = 0; index < total; index++) begin
      int target[$];
      target.push_back(queues[index%queue_count]);
      enqueue_frame(target, 1);
    end
    enqueue_frame(queues, 1);
    while (copies_queued != 0) begin
      request = idle_request();
      phase   = int'(now[1:0]);
      for (int offset = 0; offset < queue_count; offset++) begin
        int position;
        position = phase + offset;
        if (position >= queue_count) position -= queue_count;
        if (position >= queue_count) position -= queue_count;
        if (add_dequeue(request, queues[position])) break;
      end
      run_cycle(request);
    end
    while (release_plan.size() != 0) begin
      request = idle_request();
      if (!add_release(request)) fail("release plan stalled");
      run_cycle(request);
    end
    idle_cycles(4);
    if (frames_live != 0) fail("frames left after sustained releases");
  endtask

  // Unicast pushouts whose releases wait in the release FIFO while the egress releases frames of
  // the same size, so unmarked frees pass the pushed-out frames.
  task automatic directed_mark();
    int pushed_queue;
    int sent_queue;
    request_t request;
    pushed_queue = queue_of(0, 0);
    sent_queue   = queue_of(NUM_PORTS - 1, 0);
    foreach (reserve[index]) reserve[index] = 0;

    for (int round = 0; round < 4; round++) begin
      int cells;
      cells = (round == 3) ? 1 : 2 + round;
      repeat (5) enqueue_frame('{pushed_queue}, cells);
      repeat (5) enqueue_frame('{sent_queue}, cells);
      idle_cycles(1);
      while (lists[sent_queue].size() != 0) begin
        request = idle_request();
        void'(add_dequeue(request, sent_queue));
        run_cycle(request);
      end

      // pushouts every cycle against egress releases every cycle
      while (lists[pushed_queue].size() != 0 || release_plan.size() != 0) begin
        request = idle_request();
        if (lists[pushed_queue].size() != 0) add_pushout(request, pushed_queue);
        void'(add_release(request));
        run_cycle(request);
      end
      drain();
    end
  endtask

  // Fills every entry, empties the queues two removals a cycle, and fills them again.
  task automatic directed_pool();
    int queues[$];
    request_t request;
    foreach (reserve[index]) reserve[index] = 0;
    for (int port = 0; port < NUM_PORTS && port < 4; port++) queues.push_back(queue_of(port, 0));

    for (int round = 0; round < 2; round++) begin
      // fill, recording one frame and appending another each cycle
      while (copies_queued + pending.size() < NUM_CELLS) begin
        int target[$];
        int phase;
        phase   = int'(now[1:0]);
        request = idle_request();
        target.push_back(queues[phase]);
        void'(add_frame(request, target, 1));
        void'(add_append(request));
        run_cycle(request);
      end
      while (pending.size() != 0) begin
        request = idle_request();
        void'(add_append(request));
        run_cycle(request);
      end
      idle_cycles(1);
      if (queue_free_entries != 0) fail("entry pool not empty after filling every entry");

      // dequeue from the first two queues, push out of the last two
      while (copies_queued != 0) begin
        int phase;
        phase   = int'(now[0]);
        request = idle_request();
        void'(add_dequeue(request, queues[phase]));
        if (!request.dequeue) void'(add_dequeue(request, queues[1-phase]));
        if (lists[queues[2]].size() != 0) add_pushout(request, queues[2]);
        else add_pushout(request, queues[3]);
        if (lists[queues[2]].size() == 0 && lists[queues[3]].size() == 0) begin
          request.pushout = 0;
        end
        if (copies_queued < NUM_CELLS / 4) void'(add_release(request));
        run_cycle(request);
      end
      drain();
    end
  endtask

  // TEST
  initial begin
    string  size;
    string  mode;
    longint cycles;
    selected = 0;
    running = 0;
    cover_dequeue_beats_pushout = 0;
    cover_append_as_last_leaves = 0;
    cover_stale_cancel = 0;
    cover_back_to_back = 0;
    cover_pushout_back_to_back = 0;
    cover_two_frees = 0;
    cover_reserve_cancel = 0;
    cover_protected_cancel = 0;
    cover_not_ready_cancel = 0;
    cover_last_by_egress = 0;
    cover_last_by_pushout = 0;
    cover_release_same_cycle = 0;
    cover_release_next_cycle = 0;
    cover_frame_reuse = 0;
    cover_chains = 0;
    cover_stash_spill = 0;
    cover_stash_fill = 0;
    cover_marked_unicast = 0;
    cover_marked_multicast = 0;
    cover_same_size_passed = 0;
    cover_counted_kept = 0;
    rst_n = 0;
    drive_idle();
    foreach (reserve[queue]) reserve[queue] = 0;
    drive_reserve();
    if (!$value$plusargs("size=%s", size)) size = "small";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (size == SIZE_NAME) begin
      selected = 1;
      test_name = $sformatf("qm_%s_%s", SIZE_NAME, mode);
      now = 0;
      cycle_limit = cycles * 4 + 40 * NUM_CELLS + 20000;
      model_reset();
      repeat (3) @(posedge clk);
      #1;
      rst_n   = 1;
      running = 1;
      choose_active_queues();
      case (mode)
        "random": begin
          random_traffic(cycles, 1);
          drain();
        end
        "directed": begin
          directed_meetings();
          directed_release_orders();
          directed_release_rate();
        end
        "pool":  directed_pool();
        "mark":  directed_mark();
        default: fail($sformatf("unknown mode %s", mode));
      endcase
      $display("%s: %0d cycles, %0d chains", test_name, now, cover_chains);
      $display("%s: dequeue beats pushout %0d, append as last leaves %0d, stale cancels %0d",
               test_name, cover_dequeue_beats_pushout, cover_append_as_last_leaves,
               cover_stale_cancel);
      $display("%s: back-to-back removals %0d, back-to-back pushouts %0d, two frees %0d",
               test_name, cover_back_to_back, cover_pushout_back_to_back, cover_two_frees);
      $display("%s: pushout cancelled by reserve %0d, by class %0d, not ready %0d", test_name,
               cover_reserve_cancel, cover_protected_cancel, cover_not_ready_cancel);
      $display("%s: multicast last released by egress %0d, by pushout %0d", test_name,
               cover_last_by_egress, cover_last_by_pushout);
      $display("%s: one frame released twice in a cycle %0d, on consecutive cycles %0d", test_name,
               cover_release_same_cycle, cover_release_next_cycle);
      $display("%s: entry stash writes %0d, reads %0d", test_name, cover_stash_spill,
               cover_stash_fill);
      $display("%s: marked frees unicast %0d, multicast %0d, same size passing a pushout %0d",
               test_name, cover_marked_unicast, cover_marked_multicast, cover_same_size_passed);

      // MEETINGS THE RUN MUST HAVE REACHED
      case (mode)
        "random": begin
          expect_count("dequeue beating a pushout", cover_dequeue_beats_pushout, 5);
          expect_count("append as the last copy leaves", cover_append_as_last_leaves, 5);
          expect_count("stale dequeue cancelled", cover_stale_cancel, 20);
          expect_count("back-to-back removals", cover_back_to_back, 20);
          expect_count("back-to-back pushouts", cover_pushout_back_to_back, 5);
          expect_count("two frees in a cycle", cover_two_frees, 20);
          expect_count("pushout cancelled by reserve", cover_reserve_cancel, 5);
          expect_count("pushout cancelled by class", cover_protected_cancel, 5);
          expect_count("pushout not ready", cover_not_ready_cancel, 5);
          expect_count("multicast freed by egress", cover_last_by_egress, 5);
          expect_count("multicast freed by pushout", cover_last_by_pushout, 5);
          expect_count("releases of one frame in one cycle", cover_release_same_cycle, 1);
          expect_count("releases of one frame back to back", cover_release_next_cycle, 5);
          expect_count("entry stash writes", cover_stash_spill, 5);
          expect_count("entry stash reads", cover_stash_fill, 5);
          expect_count("marked unicast free", cover_marked_unicast, 20);
          expect_count("marked multicast free", cover_marked_multicast, 5);
        end
        "mark": begin
          expect_count("marked unicast free", cover_marked_unicast, 20);
          expect_count("same-size free passing a pushout", cover_same_size_passed, 8);
        end
        "directed": begin
          expect_count("dequeue beating a pushout", cover_dequeue_beats_pushout, 2);
          expect_count("append as the last copy leaves", cover_append_as_last_leaves, 2);
          expect_count("back-to-back pushouts", cover_pushout_back_to_back, 4);
          expect_count("releases of one frame in one cycle", cover_release_same_cycle, 2);
          expect_count("releases of one frame back to back", cover_release_next_cycle, 4);
        end
        default: begin
          expect_count("two frees in a cycle", cover_two_frees, NUM_CELLS / 4);
          expect_count("frame id reuse", cover_frame_reuse, NUM_CELLS / 2);
          expect_count("entry stash writes", cover_stash_spill, NUM_CELLS / 8);
          expect_count("entry stash reads", cover_stash_fill, NUM_CELLS / 8);
        end
      endcase
      $display("%s: pushout releases counted without a free %0d", test_name, cover_counted_kept);
      if (mode == "random") begin
        expect_count("pushout release counted without a free", cover_counted_kept, 5);
      end
      $display("RESULT %s PASS", test_name);
      $finish;
    end
  end

endmodule
