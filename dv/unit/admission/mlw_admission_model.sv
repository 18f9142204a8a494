// Cycle model of the admission engine: write-slot rules, pools, pushout trigger and Max.
class mlw_admission_model #(
    int NUM_PORTS = 16,
    int NUM_CLASSES = 8,
    int NUM_CELLS = 4096,
    bit EXACT_VICTIM = 1'b0
);
  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int PROTECTED = NUM_CLASSES - 1;
  localparam int HEADROOM_CELLS = (NUM_CELLS / 4 < 32) ? NUM_CELLS / 4 : 32;
  localparam int BURST_ENTRIES = 43 - NUM_PORTS + 2;
  localparam int HEADROOM_ENTRIES_FULL = (BURST_ENTRIES > 2 * NUM_PORTS) ? BURST_ENTRIES :
      2 * NUM_PORTS;
  localparam int HEADROOM_ENTRIES = (NUM_CELLS / 4 < HEADROOM_ENTRIES_FULL) ? NUM_CELLS / 4 :
      HEADROOM_ENTRIES_FULL;
  localparam int HEADROOM_ENTRIES_BASE = (NUM_CELLS / 4 < 2 * NUM_PORTS) ? NUM_CELLS / 4 :
      2 * NUM_PORTS;
  localparam int DEMAND_CYCLES = 43;
  localparam int FRAME_CELLS = 32;
  localparam int FIFO_DEPTH = 16;
  localparam int PROMISE_DEPTH = 16;
  localparam int REMOVAL_ALLOWANCE = 4;
  localparam int COUNT_MAX = 8191;

  // INPUTS OF THE CYCLE
  bit slot_valid;
  bit slot_first;
  bit slot_last;
  bit slot_error;
  int slot_port;
  int slot_class;
  bit [15:0] slot_destinations;
  bit fire;
  int free_cells;
  int queue_free_entries;
  int frames[NUM_QUEUES];
  int length[NUM_QUEUES];
  int head_cells[NUM_QUEUES];
  bit head_multicast[NUM_QUEUES];
  int head_frame[NUM_QUEUES];
  bit head_valid[NUM_QUEUES];
  bit append_valid;
  int append_queue;
  int append_cells;
  bit replicator_release_valid;
  bit replicator_release_protected;
  bit free_valid;
  bit free_pushout;
  int free_record_cells;
  int free_record_planned;
  int free_charge_target;
  int free_charge_cells;
  bit pushout_ready;
  bit response_valid;
  bit response_done;
  bit response_multicast;
  int response_queue;
  int response_cells;
  int response_frame;
  int class_limit[NUM_CLASSES];
  int reserve[NUM_QUEUES];
  bit reserve_write_valid;
  int reserve_write_queue;
  int reserve_write_value;
  bit pushout_enable;

  // EXPECTED OUTPUTS
  bit expect_write;
  bit [15:0] expect_copies;
  int expect_charge_queue;
  int expect_charge_cells;
  bit expect_drop_valid;
  int expect_drop_class;
  bit [15:0] expect_drop_copies;
  int expect_held_cells;
  int expect_held_entries;
  int expect_max_queue;
  int expect_max_key;
  bit expect_pushout_valid;
  int expect_pushout_queue;

  // STATE
  bit frame_active[NUM_PORTS];
  bit frame_in_reserve[NUM_PORTS];
  bit frame_exempt[NUM_PORTS];
  int frame_class[NUM_PORTS];
  bit [15:0] frame_copies[NUM_PORTS];
  int frame_charge_queue[NUM_PORTS];
  int frame_charged[NUM_PORTS];
  int frame_written[NUM_PORTS];
  int pending[NUM_QUEUES];
  int pending_frames[NUM_QUEUES];
  int used[NUM_QUEUES];
  int total_pending_frames;
  int fifo_slots[2];
  int held_cells_history[2];
  int held_entries_history[2];
  bit history_unset;
  int entries_returned_history[2];
  bit guard[NUM_PORTS];
  bit kept[NUM_PORTS];  // exempt frames in flight when their charge queue was written
  bit frame_tail[NUM_PORTS];  // admitted with the pushout enable low, and low since
  int raise;
  int raise_of[NUM_QUEUES];
  int raise_summed;  // every increase added, as before the raise was kept per queue
  int shortfall[NUM_QUEUES];
  int shortfall_written[NUM_QUEUES];  // as set by the last write, never lowered
  int shortfall_pending;
  int shortfall_pending_queue;  // -1: no tail-drop write in the last cycle
  int changed_queue[$];  // used or owed changed in the last cycle
  int changed_value[$];
  int lowered_queue[$];  // the cycle before
  int lowered_value[$];
  int demand;
  bit request_valid;
  int request_queue;
  bit awaiting;
  int awaiting_estimate;
  int awaiting_frame;
  bit awaiting_multicast;
  int promised;
  typedef struct {
    int frame;
    int cells;
  } promise_t;
  promise_t promises[$];
  int max_queue;
  int runner_queue;
  int scan_queue;
  bit append_seen;
  int append_seen_queue;
  int key_history1[NUM_QUEUES];
  int key_history2[NUM_QUEUES];

  // VALUES OF THE CYCLE
  int key[NUM_QUEUES];
  int held_cells_now;
  int shared_free;
  int shared_entries;
  int shortfall_now;
  int shortfall_written_now;
  int free_entries;
  bit [15:0] accepted;
  bit [15:0] refused;
  bit in_reserve_first;
  bit exempt_first;
  int charge_first;
  bit charge_now;
  bit want;
  int estimate;
  int next_max;
  int next_runner;

  // COVERAGE
  int cycle_refused_limit;
  int cycle_refused_fifo;
  int cycle_refused_entries;
  bit cycle_tail_refused;
  bit cycle_first_refused_shared;
  bit cycle_reserve_exhausted;
  bit cycle_owed_taken;
  bit cycle_owed_kept;
  bit cycle_cut;
  bit cycle_raise_used;
  bit cycle_kept_used;
  bit cycle_exempt_free;
  bit cycle_shortfall_refused;
  bit cycle_stale_admitted;
  bit cycle_summed_raise_cut;
  int cycle_max_cause;
  bit cycle_runner_change;
  int count_refused_limit;
  int count_refused_entries;
  int count_refused_fifo;
  int count_tail_refused;
  int count_first_refused_shared;
  int count_charged_cells;
  int count_reserve_exhausted;
  int count_owed_taken;
  int count_owed_kept;
  int count_cut;
  int count_issued;
  int count_done;
  int count_cancelled;
  int count_retired;
  int count_takeovers;
  int count_max_by_append;
  int count_max_by_removal;
  int count_max_by_runner;
  int count_max_by_scan;
  int count_runner_changes;
  int count_raise_writes;
  int count_raise_used;
  int count_kept_used;
  int count_exempt_free;
  int count_shortfall_writes;
  int count_shortfall_refused;
  int count_shortfall_replaced;
  int count_shortfall_lowered;
  int count_stale_admitted;
  int count_raise_lowered;
  int count_summed_raise_cut;
  int count_cut_tail;

  function new();
    reset();
  endfunction

  function void reset();
    foreach (frame_active[port]) begin
      frame_active[port] = 0;
      frame_in_reserve[port] = 0;
      frame_exempt[port] = 0;
      frame_class[port] = 0;
      frame_copies[port] = '0;
      frame_charge_queue[port] = 0;
      frame_charged[port] = 0;
      frame_written[port] = 0;
    end
    foreach (pending[queue]) begin
      pending[queue] = 0;
      pending_frames[queue] = 0;
      used[queue] = 0;
      key_history1[queue] = 0;
      key_history2[queue] = 0;
    end
    total_pending_frames = 0;
    fifo_slots = '{0, 0};
    held_cells_history = '{0, 0};
    held_entries_history = '{0, 0};
    history_unset = 1;
    entries_returned_history = '{0, 0};
    foreach (guard[port]) guard[port] = 0;
    foreach (kept[port]) kept[port] = 0;
    foreach (frame_tail[port]) frame_tail[port] = 0;
    raise = 0;
    raise_summed = 0;
    foreach (raise_of[queue]) raise_of[queue] = 0;
    foreach (shortfall[queue]) shortfall[queue] = 0;
    foreach (shortfall_written[queue]) shortfall_written[queue] = 0;
    changed_queue.delete();
    changed_value.delete();
    lowered_queue.delete();
    lowered_value.delete();
    shortfall_pending = 0;
    shortfall_pending_queue = -1;
    demand = 0;
    request_valid = 0;
    request_queue = 0;
    awaiting = 0;
    awaiting_estimate = 0;
    awaiting_frame = 0;
    awaiting_multicast = 0;
    promised = 0;
    promises.delete();
    max_queue = 0;
    runner_queue = 0;
    scan_queue = 0;
    append_seen = 0;
    append_seen_queue = 0;
  endfunction

  function int queue_of(int port, int class_index);
    return port * NUM_CLASSES + class_index;
  endfunction

  function int ones(bit [15:0] mask);
    int total = 0;
    for (int port = 0; port < NUM_PORTS; port++) total += mask[port];
    return total;
  endfunction

  function int positive(int value);
    return (value > 0) ? value : 0;
  endfunction

  function int saturate(int value);
    return (value > COUNT_MAX) ? COUNT_MAX : value;
  endfunction

  function int held_cells_sum();
    int total = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      total += positive(reserve[queue] - used[queue]);
    end
    return total;
  endfunction

  function int held_entries_sum();
    int total = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      total += positive(reserve[queue] - frames[queue] - pending_frames[queue]);
    end
    return total;
  endfunction

  // KEYS, POOLS AND MAX
  function void evaluate_pools();
    int held_entries_bound;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      key[queue] = 0;
      if (queue % NUM_CLASSES != PROTECTED && frames[queue] > 0 &&
          length[queue] - reserve[queue] >= (head_valid[queue] ? head_cells[queue] : FRAME_CELLS))
          begin
        key[queue] = length[queue] - reserve[queue];
      end
    end
    // Held cells are exact; held entries, HELD_CELLS and HELD_ENTRIES are two cycles late.
    held_cells_now = held_cells_sum();
    if (history_unset) begin
      held_cells_history = '{held_cells_now, held_cells_now};
      held_entries_history = '{held_entries_sum(), held_entries_sum()};
      history_unset = 0;
    end
    held_entries_bound = held_entries_history[1] + entries_returned_history[0] +
        entries_returned_history[1] + REMOVAL_ALLOWANCE;
    free_entries = positive(queue_free_entries - total_pending_frames);
    shared_free = positive(free_cells - held_cells_now);
    shared_entries = positive(free_entries - held_entries_bound);
    // a tail-drop write replaces the shortfall of its queue
    shortfall_now = 0;
    shortfall_written_now = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      shortfall_now += (queue == shortfall_pending_queue) ? shortfall_pending : shortfall[queue];
      shortfall_written_now += (queue == shortfall_pending_queue) ? shortfall_pending :
          shortfall_written[queue];
    end
    expect_held_cells   = saturate(held_cells_history[1]);
    expect_held_entries = saturate(held_entries_history[1]);

    if (EXACT_VICTIM) begin
      int best = 0;
      for (int queue = 1; queue < NUM_QUEUES; queue++) begin
        if (key_history2[queue] > key_history2[best]) best = queue;
      end
      expect_max_queue = best;
    end else begin
      expect_max_queue = max_queue;
    end
    expect_max_key = key[expect_max_queue];
  endfunction

  // Max, runner-up and scan of the quasi-longest queue
  function void evaluate_tracker();
    int slot_queue[5];
    bit slot_ok[5];
    int winner;
    int order[5] = '{1, 0, 2, 3, 4};
    slot_queue = '{max_queue, runner_queue, scan_queue, append_seen_queue, response_queue};
    slot_ok = '{1, 1, 1, append_seen, response_valid && response_done};
    winner = 0;
    for (int slot = 1; slot < 5; slot++) begin
      if (slot_ok[slot] && key[slot_queue[slot]] > key[slot_queue[winner]]) winner = slot;
    end
    next_max = slot_queue[winner];
    cycle_max_cause = (next_max != max_queue) ? winner : 0;
    next_runner = runner_queue;
    begin
      int best = -1;
      foreach (order[position]) begin
        int slot = order[position];
        if (slot_ok[slot] && slot_queue[slot] != next_max) begin
          if (best < 0 || key[slot_queue[slot]] > key[slot_queue[best]]) best = slot;
        end
      end
      if (best >= 0) next_runner = slot_queue[best];
    end
    cycle_runner_change = next_runner != runner_queue;
  endfunction

  // PUSHOUT TRIGGER
  function bit counted_pop();
    return free_pushout && promises.size() > 0;
  endfunction

  function void evaluate_pushout();
    bit issue;
    bit earlier;
    int view;
    expect_pushout_valid = request_valid && pushout_enable;
    expect_pushout_queue = request_queue;
    issue = expect_pushout_valid && pushout_ready;
    // A multicast copy promises its frame's cells, unless an earlier pushout of the same frame is
    // still uncounted. Then it takes that promise over when it is done.
    earlier = 0;
    if (head_valid[request_queue] && head_multicast[request_queue]) begin
      for (int index = counted_pop() ? 1 : 0; index < promises.size(); index++) begin
        if (promises[index].frame == head_frame[request_queue]) earlier = 1;
      end
      if (awaiting && response_valid && response_done && awaiting_multicast &&
          awaiting_frame == head_frame[request_queue]) begin
        earlier = 1;
      end
    end
    if (!head_valid[request_queue]) estimate = FRAME_CELLS;
    else if (earlier) estimate = 0;
    else estimate = head_cells[request_queue];
    view = promised + (issue ? estimate : 0);
    want = pushout_enable && key[expect_max_queue] > 0 &&
        (shared_free + view <= HEADROOM_CELLS ||
         shared_entries + (issue ? 1 : 0) <=
         (demand > 0 ? HEADROOM_ENTRIES : HEADROOM_ENTRIES_BASE)) &&
        promises.size() + 2 <= PROMISE_DEPTH;
  endfunction

  // Rest of a maximum frame still owed to the charge queue (exempt frames) or still to be
  // covered by shared free (other frames, whose charged cells count as taken from shared)
  function int rest_of(int port);
    if (frame_exempt[port]) return FRAME_CELLS - frame_written[port];
    return FRAME_CELLS - frame_written[port] + frame_charged[port];
  endfunction

  function int room_of(int charge_queue);
    int room = reserve[charge_queue] - used[charge_queue];
    for (int other = 0; other < NUM_PORTS; other++) begin
      if (frame_active[other] && frame_exempt[other] && frame_charge_queue[other] == charge_queue)
      begin
        room -= rest_of(other);
      end
    end
    return room;
  endfunction

  // WRITE SLOT
  function void evaluate_slot();
    int cls = slot_class;
    bit fifo_room;
    bit [15:0] candidate;
    bit [15:0] outside;
    bit [15:0] reserved_entry;
    int rank_all;
    int rank_outside;
    int port = slot_port;

    cycle_refused_limit = 0;
    cycle_refused_fifo = 0;
    cycle_refused_entries = 0;
    cycle_tail_refused = 0;
    cycle_first_refused_shared = 0;
    cycle_reserve_exhausted = 0;
    cycle_owed_taken = 0;
    cycle_owed_kept = 0;
    cycle_cut = 0;
    cycle_raise_used = 0;
    cycle_kept_used = 0;
    cycle_exempt_free = 0;
    cycle_shortfall_refused = 0;
    cycle_stale_admitted = 0;
    cycle_summed_raise_cut = 0;
    fifo_room = fifo_slots[(cls==PROTECTED)?1 : 0] < FIFO_DEPTH;
    candidate = '0;
    reserved_entry = '0;
    for (int destination = 0; destination < NUM_PORTS; destination++) begin
      int queue = queue_of(destination, cls);
      if (slot_destinations[destination]) begin
        if (length[queue] + pending[queue] >= class_limit[cls]) begin
          cycle_refused_limit++;
        end else if (!fifo_room) begin
          cycle_refused_fifo++;
        end else begin
          candidate[destination] = 1;
        end
      end
      reserved_entry[destination] = frames[queue] + pending_frames[queue] < reserve[queue];
    end
    outside = candidate & ~reserved_entry;
    accepted = '0;
    rank_all = 0;
    rank_outside = 0;
    for (int destination = 0; destination < NUM_PORTS; destination++) begin
      if (candidate[destination]) begin
        if (rank_all < free_entries &&
            (reserved_entry[destination] || rank_outside < shared_entries)) begin
          accepted[destination] = 1;
        end else begin
          cycle_refused_entries++;
        end
      end
      rank_all += candidate[destination];
      rank_outside += outside[destination];
    end
    refused = slot_destinations & ~accepted;
    refused &= 16'((1 << NUM_PORTS) - 1);

    in_reserve_first = accepted != 0;
    charge_first = 0;
    for (int destination = NUM_PORTS - 1; destination >= 0; destination--) begin
      if (accepted[destination]) begin
        int queue = queue_of(destination, cls);
        if (used[queue] >= reserve[queue]) in_reserve_first = 0;
        charge_first = queue;
      end
    end

    begin
      int claimed = FRAME_CELLS + shortfall_now;
      for (int other = 0; other < NUM_PORTS; other++) begin
        if (frame_active[other]) claimed += rest_of(other);
      end
      exempt_first = in_reserve_first && room_of(charge_first) >= FRAME_CELLS &&
          free_cells >= claimed;
    end

    expect_write = 0;
    charge_now   = 0;
    if (slot_error) begin
      expect_write = 0;
    end else if (slot_first) begin
      if (accepted == 0) begin
        expect_write = 0;
      end else if (in_reserve_first && (pushout_enable || exempt_first)) begin
        expect_write = free_cells > 0;
        charge_now   = expect_write;
      end else if (!pushout_enable) begin
        int need = FRAME_CELLS;
        for (int other = 0; other < NUM_PORTS; other++) begin
          if (frame_active[other] && !frame_exempt[other]) need += rest_of(other);
        end
        expect_write = shared_free > 0 && shared_free >= need + shortfall_now;
        // a frame that is not exempt never takes reserve owed to exempt frames
        charge_now = expect_write && in_reserve_first && room_of(charge_first) > 0;
        cycle_owed_kept = expect_write && in_reserve_first && !charge_now;
        cycle_tail_refused = !expect_write;
        cycle_shortfall_refused = !expect_write && shared_free > 0 && shared_free >= need;
        cycle_stale_admitted = expect_write && shared_free < need + shortfall_written_now;
      end else if (shared_free > 0) begin
        expect_write = shared_free > HEADROOM_CELLS || key[expect_max_queue] > 0;
      end
      cycle_first_refused_shared = !expect_write && accepted != 0;
    end else if (frame_active[port]) begin
      int queue = frame_charge_queue[port];
      bit open = used[queue] < reserve[queue];
      bit room_left = pushout_enable || frame_exempt[port] || room_of(queue) > 0;
      if (frame_in_reserve[port] && open && room_left && free_cells > 0) begin
        expect_write = 1;
        charge_now = 1;
        cycle_owed_taken = !frame_exempt[port] && room_of(queue) <= 0;
      end else if (frame_exempt[port] && frame_tail[port] && !pushout_enable) begin
        // the exemption counted free for the whole rest, kept covered while pushout stays off
        expect_write = free_cells > 0;
        cycle_exempt_free = expect_write && free_cells + raise <= held_cells_now;
        cycle_reserve_exhausted = 1;
      end else begin
        // a raise set by a RESERVE write in tail-drop mode stays available to frames in flight
        expect_write = free_cells + raise > held_cells_now;
        cycle_raise_used = expect_write && free_cells <= held_cells_now;
        cycle_summed_raise_cut = !expect_write && free_cells + raise_summed > held_cells_now;
        cycle_reserve_exhausted = frame_in_reserve[port];
        cycle_owed_kept = expect_write && frame_in_reserve[port] && open && free_cells > 0;
      end
      cycle_kept_used = expect_write && !charge_now && frame_exempt[port] && kept[port];
      cycle_cut = !expect_write;
    end

    expect_copies = slot_first ? accepted : frame_copies[port];
    expect_charge_queue = slot_first ? charge_first : frame_charge_queue[port];
    expect_charge_cells = (slot_first ? 0 : frame_charged[port]) + charge_now;
  endfunction

  function void evaluate();
    evaluate_pools();
    if (!EXACT_VICTIM) evaluate_tracker();
    evaluate_pushout();
    evaluate_slot();
  endfunction

  // Statistics depend on the fire of the slot
  function void evaluate_statistics();
    int port = slot_port;
    expect_drop_valid  = 0;
    expect_drop_copies = '0;
    expect_drop_class  = slot_first ? slot_class : frame_class[port];
    if (slot_valid && fire && !slot_error) begin
      bit [15:0] requested = slot_destinations;
      requested &= 16'((1 << NUM_PORTS) - 1);
      if (!expect_write && slot_first) begin
        expect_drop_valid  = requested != 0;
        expect_drop_copies = requested;
      end else if (!expect_write && frame_active[port]) begin
        expect_drop_valid  = 1;
        expect_drop_copies = frame_copies[port];
      end else if (expect_write && slot_first) begin
        expect_drop_valid  = refused != 0;
        expect_drop_copies = refused;
      end
    end
  endfunction

  // Shortfall of a queue from the state after the edge
  function int shortfall_of(int queue);
    return shortfall_with(queue, (reserve_write_valid && reserve_write_queue == queue) ?
                          reserve_write_value : reserve[queue]);
  endfunction

  function int shortfall_with(int queue, int reserve_after);
    int owed = 0;
    for (int other = 0; other < NUM_PORTS; other++) begin
      if (frame_active[other] && frame_exempt[other] && frame_charge_queue[other] == queue) begin
        owed += rest_of(other);
      end
    end
    return positive(owed - positive(reserve_after - used[queue]));
  endfunction

  function void note_lowered(int queue, bit tail_write);
    if (tail_write && queue == reserve_write_queue) return;
    changed_queue.push_back(queue);
    changed_value.push_back(shortfall_of(queue));
  endfunction

  // CLOCK EDGE
  function void advance();
    int port = slot_port;
    bit written = slot_valid && fire && expect_write;
    bit released = slot_valid && fire && !expect_write && frame_active[port];
    bit [15:0] copies = slot_first ? accepted : frame_copies[port];
    int cls = slot_first ? slot_class : frame_class[port];
    int entries_returned = 0;
    bit issue = expect_pushout_valid && pushout_ready;
    bit tail_write = reserve_write_valid && !pushout_enable;
    int raise_add = 0;
    int raise_change = 0;
    int slot_queue = ((written && !slot_first) || released) ? frame_charge_queue[port] : -1;
    bit in_flight[NUM_PORTS];

    // a copy refused for want of an entry raises the entry headroom for a frame period
    if (slot_valid && fire && !slot_error && slot_first && cycle_refused_entries > 0) begin
      demand = DEMAND_CYCLES;
    end else if (demand > 0) begin
      demand--;
    end

    // A frame admitted in tail-drop mode may be cut once pushout is enabled, as in the checker
    if (pushout_enable) begin
      foreach (frame_tail[tracked]) frame_tail[tracked] = 0;
    end

    // coverage of the cycle
    if (slot_valid && fire && !slot_error) begin
      if (slot_first) begin
        count_refused_limit += cycle_refused_limit;
        count_refused_fifo += cycle_refused_fifo;
        count_refused_entries += cycle_refused_entries;
        count_tail_refused += cycle_tail_refused;
        count_owed_kept += cycle_owed_kept;
        count_first_refused_shared += cycle_first_refused_shared;
        count_shortfall_refused += cycle_shortfall_refused;
        count_stale_admitted += cycle_stale_admitted;
      end else begin
        count_reserve_exhausted += cycle_reserve_exhausted && expect_write;
        count_owed_taken += cycle_owed_taken && expect_write;
        count_owed_kept += cycle_owed_kept;
        count_cut += cycle_cut;
        count_cut_tail += cycle_cut && frame_tail[port];
        count_summed_raise_cut += cycle_summed_raise_cut;
        count_raise_used += cycle_raise_used;
        count_kept_used += cycle_kept_used;
        count_exempt_free += cycle_exempt_free;
      end
    end
    if (!EXACT_VICTIM) begin
      case (cycle_max_cause)
        0: ;
        1: count_max_by_runner++;
        2: count_max_by_scan++;
        3: count_max_by_append++;
        default: count_max_by_removal++;
      endcase
      count_runner_changes += cycle_runner_change;
    end

    // held history is taken before the edge
    held_cells_history[1]   = held_cells_history[0];
    held_cells_history[0]   = held_cells_now;
    held_entries_history[1] = held_entries_history[0];
    held_entries_history[0] = held_entries_sum();

    // The raise of a RESERVE write is taken after the free record and before the slot.
    if (reserve_write_valid) begin
      int queue = reserve_write_queue;
      int used_mid = used[queue] - ((free_valid && free_charge_target == queue) ?
          free_charge_cells : 0);
      raise_change = positive(reserve_write_value - used_mid) - positive(reserve[queue] - used_mid);
      raise_add = positive(raise_change);
    end

    // slot
    if (written) begin
      for (int destination = 0; destination < NUM_PORTS; destination++) begin
        if (copies[destination]) begin
          pending[queue_of(destination, cls)]++;
          if (slot_first) pending_frames[queue_of(destination, cls)]++;
        end
      end
      if (charge_now) begin
        used[expect_charge_queue]++;
        count_charged_cells++;
      end
      if (slot_first) begin
        total_pending_frames += ones(accepted);
        fifo_slots[(cls==PROTECTED)?1 : 0]++;
        frame_in_reserve[port] = in_reserve_first;
        frame_exempt[port] = exempt_first;
        frame_class[port] = cls;
        frame_copies[port] = accepted;
        frame_charge_queue[port] = charge_first;
        frame_tail[port] = !pushout_enable;
        frame_written[port] = 0;
      end
      frame_active[port]  = !slot_last;
      frame_charged[port] = expect_charge_cells;
      frame_written[port]++;
    end
    if (released) begin
      for (int destination = 0; destination < NUM_PORTS; destination++) begin
        if (copies[destination]) begin
          pending[queue_of(destination, cls)] -= frame_written[port];
          pending_frames[queue_of(destination, cls)]--;
        end
      end
      used[frame_charge_queue[port]] -= frame_charged[port];
      total_pending_frames -= ones(copies);
      fifo_slots[(cls==PROTECTED)?1 : 0]--;
      entries_returned += ones(copies);
      frame_active[port] = 0;
    end

    // appends, slot returns and freed frames
    if (append_valid) begin
      pending[append_queue] -= append_cells;
      pending_frames[append_queue]--;
      total_pending_frames--;
    end
    if (replicator_release_valid) fifo_slots[replicator_release_protected?1 : 0]--;
    if (free_valid) used[free_charge_target] -= free_charge_cells;
    entries_returned_history[1] = entries_returned_history[0];
    entries_returned_history[0] = entries_returned;

    // RESERVE writes in tail-drop mode: frames in flight keep what they were admitted with
    begin
      bit any = 0;
      foreach (in_flight[other]) begin
        in_flight[other] = frame_active[other];
        guard[other] = (guard[other] || tail_write) && in_flight[other];
        kept[other] = in_flight[other] && (kept[other] || (tail_write && frame_exempt[other] &&
            frame_charge_queue[other] == reserve_write_queue));
        any |= guard[other];
      end
      // The raise of the written queue moves by the change of held, and stays at zero or above.
      // One that reaches COUNT_MAX is kept there.
      // The shortfall part of the move takes used and owed after the edge, under both reserves.
      if (tail_write && raise_of[reserve_write_queue] < COUNT_MAX) begin
        int queue = reserve_write_queue;
        int updated = positive(raise_of[queue] + raise_change +
                               shortfall_with(queue, reserve_write_value) -
                               shortfall_with(queue, reserve[queue]));
        count_raise_lowered += updated < raise_of[queue];
        raise_of[queue] = (updated > COUNT_MAX) ? COUNT_MAX : updated;
      end
      raise = 0;
      foreach (raise_of[queue]) begin
        if (!any) raise_of[queue] = 0;
        raise += raise_of[queue];
      end
      raise_summed = any ? raise_summed + (tail_write ? raise_add : 0) : 0;

      // Shortfalls lowered by the changes of two cycles ago, where the write of the last cycle does
      // not set the queue anew, then that write
      foreach (lowered_queue[index]) begin
        int queue = lowered_queue[index];
        if (queue != shortfall_pending_queue && lowered_value[index] < shortfall[queue]) begin
          shortfall[queue] = lowered_value[index];
          count_shortfall_lowered++;
        end
      end
      lowered_queue = changed_queue;
      lowered_value = changed_value;
      changed_queue.delete();
      changed_value.delete();
      if (shortfall_pending_queue >= 0) begin
        shortfall[shortfall_pending_queue] = shortfall_pending;
        shortfall_written[shortfall_pending_queue] = shortfall_pending;
      end
      if (!any) begin
        foreach (shortfall[queue]) shortfall[queue] = 0;
        foreach (shortfall_written[queue]) shortfall_written[queue] = 0;
        lowered_queue.delete();
        lowered_value.delete();
      end
      if (reserve_write_valid && !tail_write) begin
        shortfall[reserve_write_queue] = 0;
        shortfall_written[reserve_write_queue] = 0;
      end
      shortfall_pending = 0;
      shortfall_pending_queue = -1;
      count_raise_writes += tail_write && any && raise_add > 0;
      if (tail_write) begin
        count_shortfall_replaced += shortfall[reserve_write_queue] > 0;
        shortfall_pending_queue = reserve_write_queue;
        shortfall_pending = shortfall_of(reserve_write_queue);
        count_shortfall_writes += shortfall_pending > 0;
      end

      // The queues whose used or owed count changed take the shortfall again two edges later,
      // where it is lower. The written queue is set anew instead.
      if (any) begin
        if (free_valid && free_charge_target != slot_queue) begin
          note_lowered(free_charge_target, tail_write);
        end
        if (slot_queue >= 0) note_lowered(slot_queue, tail_write);
      end
    end

    // pushout promises
    begin
      int change = 0;
      bit done = response_valid && response_done;
      bit pop = counted_pop();
      if (issue) begin
        change += estimate;
        count_issued++;
      end
      if (response_valid && awaiting) change -= awaiting_estimate;
      if (response_valid && response_done) count_done++;
      if (response_valid && !response_done) count_cancelled++;
      if (pop) begin
        change -= promises[0].cells;
        void'(promises.pop_front());
        count_retired++;
      end
      if (done) begin
        if (awaiting_multicast && awaiting_estimate == 0) count_takeovers++;
        if (awaiting_multicast) begin
          foreach (promises[index]) begin
            if (promises[index].frame == response_frame) begin
              change -= promises[index].cells;
              promises[index].cells = 0;
            end
          end
        end
        change += response_cells;
        promises.push_back('{frame: response_frame, cells: response_cells});
      end
      promised += change;
      awaiting = issue;
      if (issue) begin
        awaiting_estimate = estimate;
        awaiting_frame = head_frame[request_queue];
        awaiting_multicast = head_valid[request_queue] && head_multicast[request_queue];
      end
    end
    request_valid = want;
    request_queue = expect_max_queue;

    // victim selection
    if (EXACT_VICTIM) begin
      key_history2 = key_history1;
      key_history1 = key;
    end else begin
      max_queue = next_max;
      runner_queue = next_runner;
      scan_queue = (scan_queue + 1) % NUM_QUEUES;
      append_seen = append_valid;
      append_seen_queue = append_queue;
    end
  endfunction

endclass
