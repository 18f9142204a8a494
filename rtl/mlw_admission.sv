// Admission and pushout engine: pool accounting, write-slot decisions and victim selection.
module mlw_admission
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned NUM_CELLS = 4096,  // pool sizes arrive as counts from their owners
    // verilator lint_on UNUSEDPARAM
    parameter bit EXACT_VICTIM = 1'b0,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES
) (
    input logic clk,
    input logic rst_n,

    // WRITE SLOT
    input logic ingress_admission_valid_s1,
    input slot_cell_t ingress_admission_cell_s1,
    input logic ingress_admission_fire_s1,
    output logic admission_ingress_write_s1,
    output logic admission_ingress_drop_s1,
    output port_map_t admission_ingress_copies_s1,
    output charge_t admission_ingress_charge_s1,

    // POOL AND QUEUE STATE
    input count_t buffer_free_cells,
    input count_t queue_free_entries,
    input count_t [NUM_QUEUES-1:0] queue_frames,
    input count_t [NUM_QUEUES-1:0] queue_length,
    input entry_desc_t [NUM_QUEUES-1:0] queue_head,
    input logic [NUM_QUEUES-1:0] queue_head_valid,

    // APPENDS AND RELEASES
    input logic replicator_queue_append_valid,
    input queue_id_t replicator_queue_append_queue,
    input frame_desc_t replicator_queue_append_frame,
    input logic replicator_admission_release_valid,
    input logic replicator_admission_release_protected,
    input logic queue_admission_free_valid,
    input frame_record_t queue_admission_free_record,
    input logic queue_admission_free_pushout,

    // PUSHOUT
    input logic queue_admission_pushout_ready,
    output logic admission_queue_pushout_valid,
    output queue_id_t admission_queue_pushout_queue,
    input logic queue_admission_response_valid,
    input logic queue_admission_response_done,
    input queue_id_t queue_admission_response_queue,
    input frame_desc_t queue_admission_response_frame,

    // CONFIGURATION
    input count_t [NUM_CLASSES-1:0] csr_class_limit,
    input count_t [NUM_QUEUES-1:0] csr_reserve,
    input logic csr_pushout_enable,

    // STATUS AND STATISTICS
    output count_t admission_csr_held_cells,
    output count_t admission_csr_held_entries,
    output queue_id_t admission_csr_max_queue,
    output count_t admission_csr_max_key,
    output logic admission_csr_drop_valid,
    output class_id_t admission_csr_drop_class,
    output port_map_t admission_csr_drop_copies
);

  localparam int unsigned PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned CLASS_INDEX_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;
  localparam int unsigned QUEUE_INDEX_W = $clog2(NUM_QUEUES);
  localparam int unsigned HELD_W = COUNT_W + QUEUE_INDEX_W;
  localparam int unsigned PROTECTED_CLASS = NUM_CLASSES - 1;
  localparam int unsigned SLOT_COUNT_W = $clog2(REPLICATOR_DEPTH + 1);
  localparam int unsigned PENDING_FRAMES_W = $clog2(2 * REPLICATOR_DEPTH + 1);
  localparam int unsigned RANK_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned NEED_W = FRAME_CELLS_W + PORT_INDEX_W + 1;
  localparam int unsigned OWED_W = $clog2(NUM_PORTS * MAX_FRAME_CELLS + 1);
  localparam int unsigned RETURN_W = FRAME_CELLS_W + 1;
  localparam int unsigned HEADROOM_CELLS = (NUM_CELLS / 4 < 32) ? NUM_CELLS / 4 : 32;
  localparam int unsigned HEADROOM_ENTRIES = 2 * NUM_PORTS;  // copies promised in two slots
  localparam int unsigned REMOVALS_PER_CYCLE = 2;  // dequeue port and pushout port
  localparam int unsigned FIFO_PROTECTED = 1;
  localparam int unsigned FIFO_OTHER = 0;

  typedef logic [PORT_INDEX_W-1:0] port_index_t;
  typedef logic [CLASS_INDEX_W-1:0] class_index_t;
  typedef logic [QUEUE_INDEX_W-1:0] queue_index_t;
  typedef logic [PENDING_FRAMES_W-1:0] pending_frames_t;
  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [NEED_W-1:0] need_t;
  typedef logic [OWED_W-1:0] owed_t;

  // Frame in flight on one ingress port
  typedef struct packed {
    logic active;
    logic in_reserve;
    logic exempt;  // its charge queue had a maximum frame of room at the first cell
    class_index_t class_index;
    logic [NUM_PORTS-1:0] copies;
    queue_index_t charge_queue;
    frame_cells_t charged;
    frame_cells_t written;
  } frame_state_t;

  function automatic queue_index_t queue_of(int unsigned port, class_index_t class_index);
    return queue_index_t'(port * NUM_CLASSES) + queue_index_t'(class_index);
  endfunction

  function automatic rank_t ones(logic [NUM_PORTS-1:0] mask);
    rank_t total;
    total = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      total = total + rank_t'(mask[port]);
    end
    return total;
  endfunction

  // STATE
  frame_state_t [NUM_PORTS-1:0] frame_q;
  count_t [NUM_QUEUES-1:0] pending_q;
  pending_frames_t [NUM_QUEUES-1:0] pending_frames_q;
  count_t [NUM_QUEUES-1:0] used_q;
  count_t total_pending_frames_q;
  slot_count_t [1:0] fifo_slots_q;
  need_t shared_rest_q;
  owed_t [NUM_QUEUES-1:0] reserved_rest_q;
  logic [RETURN_W-1:0] cells_returned_d1_q;
  logic [RETURN_W-1:0] cells_returned_d2_q;
  logic cell_charged_d1_q;
  logic cell_charged_d2_q;
  logic [1:0] held_ready_q;
  rank_t entries_returned_d1_q;
  rank_t entries_returned_d2_q;

  // KEYS
  count_t [NUM_QUEUES-1:0] queue_key;
  queue_index_t max_queue;
  count_t max_key;
  logic max_key_positive;

  // POOLS
  logic [HELD_W-1:0] held_cells_pipe;
  logic [HELD_W-1:0] held_entries_pipe;
  logic [HELD_W-1:0] held_cells_gross;
  logic [HELD_W-1:0] held_cells_charged;
  logic [HELD_W-1:0] held_cells_bound;
  logic [HELD_W-1:0] held_entries_bound;
  count_t [NUM_QUEUES-1:0] entries_consumed;
  count_t free_entries;
  count_t shared_free;
  count_t shared_entries;
  logic held_ready;
  count_t slot_shared_free;
  count_t slot_shared_entries;
  logic [NUM_QUEUES-1:0] reserve_open;
  logic [NUM_QUEUES-1:0] reserve_room;

  // SLOT
  slot_cell_t slot_cell;
  port_index_t slot_port;
  class_index_t cell_class;
  frame_state_t slot_frame;
  logic [NUM_PORTS-1:0] requested;
  logic [NUM_PORTS-1:0] at_limit;
  logic [NUM_PORTS-1:0] entry_reserved;
  logic [NUM_PORTS-1:0] copy_open;
  logic [NUM_PORTS-1:0] copy_room;
  logic [NUM_PORTS-1:0] candidate;
  logic [NUM_PORTS-1:0] outside;
  logic [NUM_PORTS-1:0] accepted;
  logic [NUM_PORTS-1:0] refused;
  logic fifo_room;
  logic in_reserve_first;
  queue_index_t charge_first;
  logic exempt_first;
  logic tail_room;
  logic free_any;
  logic decide_write;
  logic charge_now;
  logic [NUM_PORTS-1:0] frame_copies;
  class_index_t frame_class;
  queue_index_t frame_charge_queue;
  frame_cells_t frame_charged;
  frame_cells_t frame_written;
  logic frame_exempt;

  // EVENTS
  logic cell_written;
  logic frame_released;
  logic first_written;
  queue_index_t append_queue;
  queue_index_t free_queue;
  logic [RETURN_W-1:0] cells_returned;
  rank_t entries_returned;
  logic cell_charged;
  frame_cells_t rest_before;
  frame_cells_t rest_after;
  logic rest_after_valid;

  assign slot_cell = ingress_admission_cell_s1;
  assign slot_port = slot_cell.port[PORT_INDEX_W-1:0];
  assign cell_class = slot_cell.class_id[CLASS_INDEX_W-1:0];
  assign slot_frame = frame_q[slot_port];
  assign append_queue = replicator_queue_append_queue[QUEUE_INDEX_W-1:0];
  assign free_queue = queue_admission_free_record.charge.target[QUEUE_INDEX_W-1:0];

  // QUEUE KEYS
  // key = len - reserve when the head frame can leave without taking the queue below its reserve.
  // While the queue manager refreshes a head after a removal, the head is taken as a maximum frame,
  // so a long queue keeps its key through back-to-back pushouts instead of dropping out of Max.
  always_comb begin
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      logic [COUNT_W:0] excess;
      count_t head_cells;
      excess = {1'b0, queue_length[queue]} - {1'b0, csr_reserve[queue]};
      head_cells = queue_head_valid[queue] ? count_t'(queue_head[queue].frame.cells) :
          count_t'(MAX_FRAME_CELLS);
      queue_key[queue] = '0;
      if ((queue % NUM_CLASSES) != PROTECTED_CLASS && queue_frames[queue] != '0 && !excess[COUNT_W]
          && excess[COUNT_W-1:0] >= head_cells) begin
        queue_key[queue] = excess[COUNT_W-1:0];
      end
    end
  end

  // VICTIM SELECTION
  if (EXACT_VICTIM) begin : g_tree
    mlw_max_tree #(
        .NUM_QUEUES(NUM_QUEUES)
    ) u_max_tree (
        .clk      (clk),
        .rst_n    (rst_n),
        .queue_key(queue_key),
        .max_queue(max_queue)
    );
  end else begin : g_tracker
    // verilator lint_off UNUSEDSIGNAL
    queue_index_t runner_queue;  // read by the checker
    queue_index_t scan_queue;  // read by the checker
    // verilator lint_on UNUSEDSIGNAL

    mlw_max_tracker #(
        .NUM_QUEUES(NUM_QUEUES)
    ) u_max_tracker (
        .clk          (clk),
        .rst_n        (rst_n),
        .queue_key    (queue_key),
        .append_valid (replicator_queue_append_valid),
        .append_queue (append_queue),
        .removal_valid(queue_admission_response_valid && queue_admission_response_done),
        .removal_queue(queue_admission_response_queue[QUEUE_INDEX_W-1:0]),
        .max_queue    (max_queue),
        .runner_queue (runner_queue),
        .scan_queue   (scan_queue)
    );
  end

  assign max_key = queue_key[max_queue];
  assign max_key_positive = (max_key != '0);

  // HELD CELLS AND ENTRIES
  always_comb begin
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      entries_consumed[queue] = queue_frames[queue] + count_t'(pending_frames_q[queue]);
    end
  end

  mlw_held_sum #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_held_cells (
      .clk     (clk),
      .rst_n   (rst_n),
      .reserve (csr_reserve),
      .consumed(used_q),
      .held_sum(held_cells_pipe)
  );

  mlw_held_sum #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_held_entries (
      .clk     (clk),
      .rst_n   (rst_n),
      .reserve (csr_reserve),
      .consumed(entries_consumed),
      .held_sum(held_entries_pipe)
  );

  // The sums lag used and pending frames by two cycles. Reserve given back in those two cycles
  // is added on top, so the decisions never see held below its true value. Cells charged in
  // those cycles are taken off, because a frame in flight must not be cut by a shared free that
  // only looks smaller. The floor at zero matters only after a RESERVE write.
  assign held_cells_gross = held_cells_pipe + HELD_W'(cells_returned_d1_q) +
      HELD_W'(cells_returned_d2_q);
  assign held_cells_charged = HELD_W'(cell_charged_d1_q) + HELD_W'(cell_charged_d2_q);
  assign held_cells_bound = (held_cells_gross > held_cells_charged) ?
      held_cells_gross - held_cells_charged : '0;
  assign held_entries_bound = held_entries_pipe + HELD_W'(entries_returned_d1_q) +
      HELD_W'(entries_returned_d2_q) + HELD_W'(2 * REMOVALS_PER_CYCLE);

  assign free_entries = (queue_free_entries > total_pending_frames_q) ?
      queue_free_entries - total_pending_frames_q : '0;
  assign shared_free = (HELD_W'(buffer_free_cells) > held_cells_bound) ?
      count_t'(HELD_W'(buffer_free_cells) - held_cells_bound) : '0;
  assign shared_entries = (HELD_W'(free_entries) > held_entries_bound) ?
      count_t'(HELD_W'(free_entries) - held_entries_bound) : '0;
  assign free_any = (buffer_free_cells != '0);

  // The held sums read zero until their pipeline has filled, so the slot sees no shared cells
  // or entries in the first two cycles after reset.
  assign held_ready = held_ready_q[1];
  assign slot_shared_free = held_ready ? shared_free : '0;
  assign slot_shared_entries = held_ready ? shared_entries : '0;

  always_comb begin
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      reserve_open[queue] = used_q[queue] < csr_reserve[queue];
      reserve_room[queue] = ({1'b0, used_q[queue]} + (COUNT_W + 1)'(reserved_rest_q[queue]) +
          (COUNT_W + 1)'(MAX_FRAME_CELLS)) <= {1'b0, csr_reserve[queue]};
    end
  end

  // FIRST CELL: COPIES
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      queue_index_t queue;
      logic [COUNT_W:0] occupancy;
      queue = queue_of(port, cell_class);
      occupancy = {1'b0, queue_length[queue]} + {1'b0, pending_q[queue]};
      requested[port] = slot_cell.destinations[port];
      at_limit[port] = occupancy >= {1'b0, csr_class_limit[cell_class]};
      entry_reserved[port] = entries_consumed[queue] < csr_reserve[queue];
      copy_open[port] = reserve_open[queue];
      copy_room[port] = reserve_room[queue];
    end
  end

  assign fifo_room = (cell_class == class_index_t'(PROTECTED_CLASS)) ?
      (fifo_slots_q[FIFO_PROTECTED] < slot_count_t'(REPLICATOR_DEPTH)) :
      (fifo_slots_q[FIFO_OTHER] < slot_count_t'(REPLICATOR_DEPTH));
  assign candidate = requested & ~at_limit & {NUM_PORTS{fifo_room}};
  assign outside = candidate & ~entry_reserved;

  // Earlier copies of the same frame use up entries too, so each copy is ranked among the
  // frame's candidates and may take only what is left after those ranked below it.
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      rank_t rank_all;
      rank_t rank_outside;
      rank_all = '0;
      rank_outside = '0;
      for (int unsigned lower = 0; lower < port; lower++) begin
        rank_all = rank_all + rank_t'(candidate[lower]);
        rank_outside = rank_outside + rank_t'(outside[lower]);
      end
      accepted[port] = candidate[port] && (count_t'(rank_all) < free_entries) &&
          (entry_reserved[port] || (count_t'(rank_outside) < slot_shared_entries));
    end
  end

  assign refused = requested & ~accepted;
  assign in_reserve_first = (accepted != '0) && ((accepted & ~copy_open) == '0);

  always_comb begin
    logic found;
    logic room;
    found = 1'b0;
    room = 1'b0;
    charge_first = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (accepted[port] && !found) begin
        found = 1'b1;
        room = copy_room[port];
        charge_first = queue_of(port, cell_class);
      end
    end
    exempt_first = in_reserve_first && room;
  end

  // TAIL-DROP ROOM
  // The rests of the frames in flight are kept as running totals, so no sum over ports is
  // formed in the slot cycle.
  assign tail_room = ({1'b0, slot_shared_free}) >= (COUNT_W + 1)'(MAX_FRAME_CELLS) +
      (COUNT_W + 1)'(shared_rest_q);

  // WRITE OR DROP
  always_comb begin
    decide_write = 1'b0;
    charge_now   = 1'b0;
    if (slot_cell.error) begin
      decide_write = 1'b0;
    end else if (slot_cell.first) begin
      if (accepted == '0) begin
        decide_write = 1'b0;
      end else if (in_reserve_first && (csr_pushout_enable || exempt_first)) begin
        decide_write = free_any;
        charge_now   = free_any;
      end else if (!csr_pushout_enable) begin
        decide_write = tail_room;
        charge_now   = tail_room && in_reserve_first;
      end else if (slot_shared_free != '0) begin
        decide_write = (slot_shared_free > count_t'(HEADROOM_CELLS)) || max_key_positive;
      end
    end else if (slot_frame.active) begin
      if (slot_frame.in_reserve && reserve_open[slot_frame.charge_queue] && free_any) begin
        decide_write = 1'b1;
        charge_now   = 1'b1;
      end else begin
        decide_write = (slot_shared_free != '0);
      end
    end
  end

  assign frame_copies = slot_cell.first ? accepted : slot_frame.copies;
  assign frame_class = slot_cell.first ? cell_class : slot_frame.class_index;
  assign frame_charge_queue = slot_cell.first ? charge_first : slot_frame.charge_queue;
  assign frame_charged = (slot_cell.first ? '0 : slot_frame.charged) + frame_cells_t'(charge_now);
  assign frame_exempt = slot_cell.first ? exempt_first : slot_frame.exempt;

  assign admission_ingress_write_s1 = ingress_admission_valid_s1 && decide_write;
  assign admission_ingress_drop_s1 = ingress_admission_valid_s1 && !decide_write;
  assign admission_ingress_copies_s1 = port_map_t'(frame_copies);
  assign admission_ingress_charge_s1 = '{
          target: queue_id_t'(frame_charge_queue),
          cells: frame_charged
      };

  // DROP STATISTICS
  always_comb begin
    admission_csr_drop_valid  = 1'b0;
    admission_csr_drop_copies = '0;
    admission_csr_drop_class  = class_id_t'(frame_class);
    if (ingress_admission_valid_s1 && ingress_admission_fire_s1 && !slot_cell.error) begin
      if (!decide_write && slot_cell.first) begin
        admission_csr_drop_valid  = (requested != '0);
        admission_csr_drop_copies = port_map_t'(requested);
      end else if (!decide_write && slot_frame.active) begin
        admission_csr_drop_valid  = 1'b1;
        admission_csr_drop_copies = port_map_t'(slot_frame.copies);
      end else if (decide_write && slot_cell.first) begin
        admission_csr_drop_valid  = (refused != '0);
        admission_csr_drop_copies = port_map_t'(refused);
      end
    end
  end

  // EVENTS OF THIS CYCLE
  assign cell_written = ingress_admission_valid_s1 && ingress_admission_fire_s1 && decide_write;
  assign first_written = cell_written && slot_cell.first;
  assign frame_released = ingress_admission_valid_s1 && ingress_admission_fire_s1 &&
      !decide_write && slot_frame.active;
  assign cells_returned = (frame_released ? RETURN_W'(slot_frame.charged) : '0) +
      (queue_admission_free_valid ? RETURN_W'(queue_admission_free_record.charge.cells) : '0);
  assign entries_returned = frame_released ? ones(slot_frame.copies) : '0;
  assign cell_charged = cell_written && charge_now;

  // REST OF A MAXIMUM FRAME
  // An exempt frame still owes its charge queue the rest of a maximum frame. Any other frame
  // may still take the rest of a maximum frame from shared free, and its charged cells count as
  // taken from shared too, because they may use reserve that an exempt frame is owed.
  function automatic frame_cells_t rest_of(logic exempt, frame_cells_t written,
                                           frame_cells_t charged);
    return frame_cells_t'(MAX_FRAME_CELLS) - written + (exempt ? '0 : charged);
  endfunction

  assign frame_written = slot_cell.first ? frame_cells_t'(1) : slot_frame.written + 1'b1;
  assign rest_before = rest_of(slot_frame.exempt, slot_frame.written, slot_frame.charged);
  assign rest_after = rest_of(frame_exempt, frame_written, frame_charged);
  assign rest_after_valid = cell_written && !slot_cell.last;

  // FRAME IN FLIGHT PER PORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else if (cell_written) begin
      if (slot_cell.first) begin
        frame_q[slot_port] <= '{
            active: !slot_cell.last,
            in_reserve: in_reserve_first,
            exempt: exempt_first,
            class_index: cell_class,
            copies: accepted,
            charge_queue: charge_first,
            charged: frame_charged,
            written: frame_cells_t'(1)
        };
      end else begin
        frame_q[slot_port].active  <= !slot_cell.last;
        frame_q[slot_port].charged <= frame_charged;
        frame_q[slot_port].written <= frame_written;
      end
    end else if (frame_released) begin
      frame_q[slot_port].active <= 1'b0;
    end
  end

  // PENDING, PENDING FRAMES AND USED PER QUEUE
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    logic member;
    logic appended;
    logic charged_here;
    logic returned_here;
    logic freed_here;
    logic update;

    assign member = frame_copies[queue/NUM_CLASSES] &&
        (frame_class == class_index_t'(queue % NUM_CLASSES));
    assign appended = replicator_queue_append_valid && (append_queue == queue_index_t'(queue));
    assign charged_here = cell_charged && (frame_charge_queue == queue_index_t'(queue));
    assign returned_here = frame_released && (slot_frame.charge_queue == queue_index_t'(queue));
    assign freed_here = queue_admission_free_valid && (free_queue == queue_index_t'(queue));
    assign update = ((cell_written || frame_released) && member) || appended;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[queue] <= '0;
        pending_frames_q[queue] <= '0;
      end else if (update) begin
        pending_q[queue] <= pending_q[queue]
            + count_t'(cell_written && member)
            - ((frame_released && member) ? count_t'(slot_frame.written) : '0)
            - (appended ? count_t'(replicator_queue_append_frame.cells) : '0);
        pending_frames_q[queue] <= pending_frames_q[queue]
            + pending_frames_t'(first_written && member)
            - pending_frames_t'(frame_released && member)
            - pending_frames_t'(appended);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        used_q[queue] <= '0;
      end else if (charged_here || returned_here || freed_here) begin
        used_q[queue] <= used_q[queue]
            + count_t'(charged_here)
            - (returned_here ? count_t'(slot_frame.charged) : '0)
            - (freed_here ? count_t'(queue_admission_free_record.charge.cells) : '0);
      end
    end
  end

  // RESTS OF FRAMES IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_rest_q <= '0;
    end else if (cell_written || frame_released) begin
      shared_rest_q <= shared_rest_q
          - ((slot_frame.active && !slot_frame.exempt) ? need_t'(rest_before) : '0)
          + ((rest_after_valid && !frame_exempt) ? need_t'(rest_after) : '0);
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_owed
    logic owed_before;
    logic owed_after;

    assign owed_before = slot_frame.active && slot_frame.exempt &&
        (slot_frame.charge_queue == queue_index_t'(queue));
    assign owed_after = rest_after_valid && frame_exempt &&
        (frame_charge_queue == queue_index_t'(queue));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reserved_rest_q[queue] <= '0;
      end else if ((cell_written || frame_released) && (owed_before || owed_after)) begin
        reserved_rest_q[queue] <= reserved_rest_q[queue]
            - (owed_before ? owed_t'(rest_before) : '0)
            + (owed_after ? owed_t'(rest_after) : '0);
      end
    end
  end

  // PROMISED ENTRIES AND REPLICATOR SLOTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_pending_frames_q <= '0;
    end else if (first_written || frame_released || replicator_queue_append_valid) begin
      total_pending_frames_q <=
          total_pending_frames_q + (first_written ? count_t'(ones(accepted)) : '0) -
          (frame_released ? count_t'(ones(slot_frame.copies)) : '0) -
          count_t'(replicator_queue_append_valid);
    end
  end

  for (genvar fifo = 0; fifo < 2; fifo++) begin : g_fifo
    logic taken;
    logic given;
    logic returned;

    assign taken = first_written &&
        ((cell_class == class_index_t'(PROTECTED_CLASS)) == (fifo == FIFO_PROTECTED));
    assign given = frame_released &&
        ((slot_frame.class_index == class_index_t'(PROTECTED_CLASS)) == (fifo == FIFO_PROTECTED));
    assign returned = replicator_admission_release_valid &&
        (replicator_admission_release_protected == (fifo == FIFO_PROTECTED));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fifo_slots_q[fifo] <= '0;
      end else if (taken || given || returned) begin
        fifo_slots_q[fifo] <= fifo_slots_q[fifo] + slot_count_t'(taken) - slot_count_t'(given) -
            slot_count_t'(returned);
      end
    end
  end

  // RESERVE RETURNED AND CHARGED IN THE LAST TWO CYCLES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_returned_d1_q   <= '0;
      cells_returned_d2_q   <= '0;
      cell_charged_d1_q     <= 1'b0;
      cell_charged_d2_q     <= 1'b0;
      held_ready_q          <= '0;
      entries_returned_d1_q <= '0;
      entries_returned_d2_q <= '0;
    end else begin
      cells_returned_d1_q   <= cells_returned;
      cells_returned_d2_q   <= cells_returned_d1_q;
      cell_charged_d1_q     <= cell_charged;
      cell_charged_d2_q     <= cell_charged_d1_q;
      held_ready_q          <= {held_ready_q[0], 1'b1};
      entries_returned_d1_q <= entries_returned;
      entries_returned_d2_q <= entries_returned_d1_q;
    end
  end

  // PUSHOUT
  queue_index_t pushout_queue;
  count_t promised_cells;
  logic pushout_issue;

  mlw_pushout_engine #(
      .NUM_QUEUES      (NUM_QUEUES),
      .HEADROOM_CELLS  (HEADROOM_CELLS),
      .HEADROOM_ENTRIES(HEADROOM_ENTRIES)
  ) u_pushout_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .pushout_enable   (csr_pushout_enable),
      .shared_free_cells(shared_free),
      .shared_entries   (shared_entries),
      .max_queue        (max_queue),
      .max_key_positive (max_key_positive),
      .queue_head       (queue_head),
      .queue_head_valid (queue_head_valid),
      .pushout_ready    (queue_admission_pushout_ready),
      .pushout_valid    (admission_queue_pushout_valid),
      .pushout_queue    (pushout_queue),
      .response_valid   (queue_admission_response_valid),
      .response_done    (queue_admission_response_done),
      .response_frame   (queue_admission_response_frame),
      .free_valid       (queue_admission_free_valid),
      .free_record      (queue_admission_free_record),
      .free_pushout     (queue_admission_free_pushout),
      .promised_cells   (promised_cells),
      .pushout_issue    (pushout_issue)
  );

  assign admission_queue_pushout_queue = queue_id_t'(pushout_queue);

  // STATUS
  localparam logic [HELD_W-1:0] COUNT_LIMIT = HELD_W'({COUNT_W{1'b1}});

  assign admission_csr_held_cells = (held_cells_pipe > COUNT_LIMIT) ? '1 :
      count_t'(held_cells_pipe);
  assign admission_csr_held_entries = (held_entries_pipe > COUNT_LIMIT) ? '1 :
      count_t'(held_entries_pipe);
  assign admission_csr_max_queue = queue_id_t'(max_queue);
  assign admission_csr_max_key = max_key;

  // Fields the decisions do not need, high queue id bits of small builds, checker state
  // verilator lint_off UNUSEDSIGNAL
  logic unused_signals;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_signals = ^{
          replicator_queue_append_frame.frame,
          replicator_queue_append_frame.bytes,
          replicator_queue_append_frame.multicast,
          slot_cell.fill,
          replicator_queue_append_queue,
          queue_admission_response_queue,
          queue_admission_free_record,
          promised_cells,
          pushout_issue
      };

endmodule
