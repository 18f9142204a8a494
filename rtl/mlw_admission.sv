// Admission and pushout engine: pool accounting, write-slot decisions and victim selection.
module mlw_admission
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned NUM_CELLS = 4096,
    parameter bit EXACT_VICTIM = 1'b0,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES
) (
    input logic clk,
    input logic rst_n,

    // WRITE SLOT
    input logic ingress_admission_valid_s0,
    input slot_cell_t ingress_admission_cell_s0,
    input logic ingress_admission_advance_s0,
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
    input logic queue_admission_pushout_counted,
    input logic queue_egress_response_valid,
    input logic queue_egress_response_done,
    input queue_id_t queue_egress_response_queue,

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
    input logic csr_admission_reserve_valid,
    input queue_id_t csr_admission_reserve_queue,
    input count_t csr_admission_reserve_value,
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
  localparam int unsigned RANK_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned PENDING_FRAMES_W = $clog2(2 * REPLICATOR_DEPTH + 1);
  localparam int unsigned OWED_W = $clog2(NUM_PORTS * MAX_FRAME_CELLS + 1);
  localparam int unsigned HEADROOM_CELLS = (NUM_CELLS / 4 < 32) ? NUM_CELLS / 4 : 32;
  localparam int unsigned MIN_FRAME_CYCLES = 43;  // 64 bytes, preamble and gap at 1 Gb/s
  localparam int unsigned DEMAND_W = $clog2(MIN_FRAME_CYCLES + 1);
  localparam int unsigned BURST_ENTRIES = MIN_FRAME_CYCLES - NUM_PORTS + 2;
  localparam int unsigned PIPELINE_ENTRIES = 2 * NUM_PORTS;
  localparam int unsigned HEADROOM_ENTRIES_BASE = (NUM_CELLS / 4 < PIPELINE_ENTRIES) ?
      NUM_CELLS / 4 : PIPELINE_ENTRIES;
  localparam int unsigned HEADROOM_ENTRIES_FULL = (BURST_ENTRIES > PIPELINE_ENTRIES) ?
      BURST_ENTRIES : PIPELINE_ENTRIES;
  localparam int unsigned HEADROOM_ENTRIES = (NUM_CELLS / 4 < HEADROOM_ENTRIES_FULL) ?
      NUM_CELLS / 4 : HEADROOM_ENTRIES_FULL;
  localparam int unsigned HEADROOM_ENTRIES_RISE = HEADROOM_ENTRIES - HEADROOM_ENTRIES_BASE;
  // The held totals start from the sum of the RESERVE reset values, so this must match the
  // register block. The checker compares the totals with the full sums from the first cycle.
  localparam int unsigned RESERVE_RESET = NUM_CELLS / (8 * NUM_PORTS);
  localparam int unsigned HELD_RESET = NUM_PORTS * RESERVE_RESET;

  typedef logic [PORT_INDEX_W-1:0] port_index_t;
  typedef logic [CLASS_INDEX_W-1:0] class_index_t;
  typedef logic [QUEUE_INDEX_W-1:0] queue_index_t;
  typedef logic [PENDING_FRAMES_W-1:0] pending_frames_t;
  typedef logic [OWED_W-1:0] owed_t;
  typedef logic [HELD_W-1:0] held_t;
  typedef logic [COUNT_W:0] amount_t;

  // STATE
  // The per-queue counters and the held cells take the slot of a cycle one cycle late. The names
  // without the suffix carry the counts with that slot applied, which every decision reads.
  // verilator lint_off UNUSEDSIGNAL
  count_t [NUM_QUEUES-1:0] pending_q;  // read by the top-level cover
  // verilator lint_on UNUSEDSIGNAL
  pending_frames_t [NUM_QUEUES-1:0] pending_frames;
  count_t [NUM_QUEUES-1:0] used;
  owed_t [NUM_QUEUES-1:0] reserved_rest;
  logic outcome_released;
  logic outcome_charged;
  held_t held_cells;
  held_t held_cells_d2;
  count_t free_used;  // used and reserve of the queues that change in this cycle
  count_t free_reserve;
  count_t write_reserve;
  amount_t write_used_mid;
  amount_t release_used;
  count_t release_reserve;
  logic [DEMAND_W-1:0] demand_q;

  // RESERVE WRITES
  held_t reserve_raise;
  held_t shortfall_carry;
  held_t shortfall_add_d1;
  logic shortfall_clear;
  logic write_valid_d1;
  queue_index_t write_queue_d1;
  count_t write_old_d1;
  count_t write_value_d1;

  // KEYS
  queue_index_t max_queue;
  count_t max_key;
  logic max_key_positive;

  // QUEUE TESTS
  logic [NUM_QUEUES-1:0] queue_at_limit;
  logic [NUM_QUEUES-1:0] queue_entry_reserved;
  logic [NUM_QUEUES-1:0] queue_entry_within;
  logic [NUM_QUEUES-1:0] queue_open;
  logic [NUM_QUEUES-1:0] queue_room;
  logic [NUM_QUEUES-1:0] queue_room_any;

  // POOLS
  count_t shared_free;
  count_t shared_entries;
  logic [2*NUM_PORTS-1:0] free_levels;  // thermometer codes of free and shared entries
  logic [2*NUM_PORTS-1:0] shared_levels;
  logic [RANK_W-1:0] accepted_before;
  logic shared_any;
  logic shared_above_headroom;
  logic raised_room;

  // SLOT
  port_index_t slot_port;
  logic [NUM_PORTS-1:0] accepted;
  logic [NUM_PORTS-1:0] accepted_reserved;
  logic [NUM_PORTS-1:0] released_within;
  logic [NUM_PORTS-1:0] frame_copies;
  class_index_t frame_class;
  queue_index_t frame_charge_queue;
  queue_index_t slot_charge_queue;  // frame in flight on the slot port
  frame_cells_t slot_charged;
  frame_cells_t slot_written;
  logic [NUM_PORTS-1:0] slot_copies;
  logic [NUM_PORTS-1:0] flight_others;
  logic flight_slot;

  // EVENTS
  logic cell_written;
  logic first_written;
  logic frame_released;
  logic cell_charged;
  logic owed_leaving;
  logic owed_entering;
  logic entry_refused;
  frame_cells_t rest_before;
  frame_cells_t rest_owed_after;
  queue_index_t append_queue;
  queue_index_t free_queue;
  frame_cells_t cells_freed;
  logic reserve_write;
  logic tail_write;
  queue_index_t write_queue;
  logic write_charge_hit;  // the slot charges the queue being written
  logic free_charge_hit;
  logic slot_change;

  assign append_queue = replicator_queue_append_queue[QUEUE_INDEX_W-1:0];
  assign free_queue = queue_admission_free_record.charge.target[QUEUE_INDEX_W-1:0];
  assign cells_freed = queue_admission_free_valid ? queue_admission_free_record.charge.cells : '0;
  assign reserve_write = csr_admission_reserve_valid;
  assign tail_write = reserve_write && !csr_pushout_enable;
  assign write_queue = csr_admission_reserve_queue[QUEUE_INDEX_W-1:0];

  // KEYS AND VICTIM
  mlw_admission_victim #(
      .NUM_QUEUES  (NUM_QUEUES),
      .NUM_CLASSES (NUM_CLASSES),
      .EXACT_VICTIM(EXACT_VICTIM)
  ) u_victim (
      .clk             (clk),
      .rst_n           (rst_n),
      .queue_frames    (queue_frames),
      .queue_length    (queue_length),
      .queue_head      (queue_head),
      .queue_head_valid(queue_head_valid),
      .csr_reserve     (csr_reserve),
      .append_valid    (replicator_queue_append_valid),
      .append_queue    (append_queue),
      .removal_valid   (queue_admission_response_valid && queue_admission_response_done),
      .removal_queue   (queue_admission_response_queue[QUEUE_INDEX_W-1:0]),
      .max_queue       (max_queue),
      .max_key         (max_key),
      .max_key_positive(max_key_positive)
  );

  // HELD CELLS AND POOLS
  mlw_admission_held #(
      .NUM_QUEUES    (NUM_QUEUES),
      .HEADROOM_CELLS(HEADROOM_CELLS),
      .HELD_RESET    (HELD_RESET)
  ) u_held (
      .clk                  (clk),
      .rst_n                (rst_n),
      .buffer_free_cells    (buffer_free_cells),
      .used                 (used),
      .csr_reserve          (csr_reserve),
      .free_queue           (free_queue),
      .cells_freed          (cells_freed),
      .reserve_write        (reserve_write),
      .write_queue          (write_queue),
      .write_value          (csr_admission_reserve_value),
      .write_charge_hit     (write_charge_hit),
      .slot_charge_queue    (slot_charge_queue),
      .slot_charged         (slot_charged),
      .reserve_raise        (reserve_raise),
      .outcome_released     (outcome_released),
      .outcome_charged      (outcome_charged),
      .free_used            (free_used),
      .free_reserve         (free_reserve),
      .write_reserve        (write_reserve),
      .write_used_mid       (write_used_mid),
      .release_used         (release_used),
      .release_reserve      (release_reserve),
      .held_cells           (held_cells),
      .held_cells_d2        (held_cells_d2),
      .shared_free          (shared_free),
      .shared_any           (shared_any),
      .shared_above_headroom(shared_above_headroom),
      .raised_room          (raised_room)
  );

  // SLOT DECISION
  mlw_admission_slot #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_slot (
      .clk                                   (clk),
      .rst_n                                 (rst_n),
      .ingress_admission_valid_s0            (ingress_admission_valid_s0),
      .ingress_admission_cell_s0             (ingress_admission_cell_s0),
      .ingress_admission_advance_s0          (ingress_admission_advance_s0),
      .ingress_admission_valid_s1            (ingress_admission_valid_s1),
      .ingress_admission_cell_s1             (ingress_admission_cell_s1),
      .ingress_admission_fire_s1             (ingress_admission_fire_s1),
      .admission_ingress_write_s1            (admission_ingress_write_s1),
      .admission_ingress_drop_s1             (admission_ingress_drop_s1),
      .admission_ingress_copies_s1           (admission_ingress_copies_s1),
      .admission_ingress_charge_s1           (admission_ingress_charge_s1),
      .queue_at_limit                        (queue_at_limit),
      .queue_entry_reserved                  (queue_entry_reserved),
      .queue_entry_within                    (queue_entry_within),
      .queue_open                            (queue_open),
      .queue_room                            (queue_room),
      .queue_room_any                        (queue_room_any),
      .buffer_free_cells                     (buffer_free_cells),
      .held_cells                            (held_cells),
      .shared_any                            (shared_any),
      .shared_above_headroom                 (shared_above_headroom),
      .raised_room                           (raised_room),
      .free_levels                           (free_levels),
      .shared_levels                         (shared_levels),
      .accepted_before                       (accepted_before),
      .max_key_positive                      (max_key_positive),
      .csr_pushout_enable                    (csr_pushout_enable),
      .replicator_admission_release_valid    (replicator_admission_release_valid),
      .replicator_admission_release_protected(replicator_admission_release_protected),
      .write_queue                           (write_queue),
      .shortfall_carry                       (shortfall_carry),
      .shortfall_add_d1                      (shortfall_add_d1),
      .shortfall_clear                       (shortfall_clear),
      .write_charge_hit                      (write_charge_hit),
      .free_queue                            (free_queue),
      .free_charge_hit                       (free_charge_hit),
      .slot_change                           (slot_change),
      .admission_csr_drop_valid              (admission_csr_drop_valid),
      .admission_csr_drop_class              (admission_csr_drop_class),
      .admission_csr_drop_copies             (admission_csr_drop_copies),
      .cell_written                          (cell_written),
      .first_written                         (first_written),
      .frame_released                        (frame_released),
      .cell_charged                          (cell_charged),
      .owed_leaving                          (owed_leaving),
      .owed_entering                         (owed_entering),
      .entry_refused                         (entry_refused),
      .accepted                              (accepted),
      .accepted_reserved                     (accepted_reserved),
      .released_within                       (released_within),
      .frame_copies                          (frame_copies),
      .frame_class                           (frame_class),
      .frame_charge_queue                    (frame_charge_queue),
      .rest_before                           (rest_before),
      .rest_owed_after                       (rest_owed_after),
      .slot_port                             (slot_port),
      .slot_charge_queue                     (slot_charge_queue),
      .slot_charged                          (slot_charged),
      .slot_written                          (slot_written),
      .slot_copies                           (slot_copies),
      .flight_others                         (flight_others),
      .flight_slot                           (flight_slot)
  );

  // PER-QUEUE COUNTERS
  mlw_admission_queues #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_queues (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cell_written        (cell_written),
      .first_written       (first_written),
      .frame_released      (frame_released),
      .cell_charged        (cell_charged),
      .owed_leaving        (owed_leaving),
      .owed_entering       (owed_entering),
      .frame_copies        (frame_copies),
      .frame_class         (frame_class),
      .frame_charge_queue  (frame_charge_queue),
      .slot_charge_queue   (slot_charge_queue),
      .slot_written        (slot_written),
      .slot_charged        (slot_charged),
      .rest_before         (rest_before),
      .rest_owed_after     (rest_owed_after),
      .append_valid        (replicator_queue_append_valid),
      .append_queue        (append_queue),
      .append_cells        (replicator_queue_append_frame.cells),
      .free_valid          (queue_admission_free_valid),
      .free_queue          (free_queue),
      .free_cells          (cells_freed),
      .queue_length        (queue_length),
      .queue_frames        (queue_frames),
      .csr_class_limit     (csr_class_limit),
      .csr_reserve         (csr_reserve),
      .outcome_released    (outcome_released),
      .outcome_charged     (outcome_charged),
      .pending_q           (pending_q),
      .pending_frames      (pending_frames),
      .used                (used),
      .reserved_rest       (reserved_rest),
      .queue_at_limit      (queue_at_limit),
      .queue_entry_reserved(queue_entry_reserved),
      .queue_entry_within  (queue_entry_within),
      .queue_open          (queue_open),
      .queue_room          (queue_room),
      .queue_room_any      (queue_room_any)
  );

  // RESERVE WRITES IN TAIL-DROP MODE
  // The frames in flight at a write keep what they were admitted with until they have all ended.
  // A raise stays available to their later cells, and the reserve that a lowered value no longer
  // covers for exempt frames is kept from new frames.
  amount_t write_used_charged;
  amount_t write_used_returned;
  amount_t write_used_after;
  owed_t   write_owed_left;
  owed_t   write_owed_entered;
  owed_t   write_owed_after;

  assign write_used_charged = write_used_mid + 1'b1;
  assign write_used_returned = write_used_mid - amount_t'(slot_charged);
  assign write_used_after = (cell_charged && write_charge_hit) ? write_used_charged :
      (frame_released && slot_charge_queue == write_queue) ? write_used_returned :
      write_used_mid;
  assign write_owed_left = reserved_rest[write_queue] -
      ((owed_leaving && slot_charge_queue == write_queue) ? owed_t'(rest_before) : '0);
  assign write_owed_entered = write_owed_left + owed_t'(rest_owed_after);
  assign write_owed_after = (owed_entering && write_charge_hit) ? write_owed_entered :
      write_owed_left;

  // Used and owed after this cycle of the free record's queue and the slot frame's charge queue.
  // A free record on the slot frame's queue is counted in the slot's values.
  logic    free_change;
  amount_t free_used_mid;
  amount_t free_used_after;
  owed_t   free_owed;
  owed_t   free_owed_entered;
  owed_t   free_owed_after;
  amount_t slot_used_after;
  owed_t   slot_owed;
  owed_t   slot_owed_ended;
  owed_t   slot_owed_continued;
  owed_t   slot_owed_after;

  assign free_change = queue_admission_free_valid &&
      !(slot_change && free_queue == slot_charge_queue);
  assign free_used_mid = {1'b0, free_used} - amount_t'(cells_freed);
  assign free_used_after = (cell_charged && free_charge_hit) ? free_used_mid + 1'b1 : free_used_mid;
  assign free_owed = reserved_rest[free_queue];
  assign free_owed_entered = free_owed + owed_t'(rest_owed_after);
  assign free_owed_after = (owed_entering && free_charge_hit) ? free_owed_entered : free_owed;

  assign slot_used_after = cell_charged ? release_used + 1'b1 :
      frame_released ? release_used - amount_t'(slot_charged) : release_used;
  assign slot_owed = reserved_rest[slot_charge_queue];
  assign slot_owed_ended = slot_owed - owed_t'(rest_before);
  assign slot_owed_continued = slot_owed_ended + owed_t'(rest_owed_after);
  assign slot_owed_after = !owed_leaving ? slot_owed : owed_entering ? slot_owed_continued :
      slot_owed_ended;

  mlw_admission_reserve_write #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_QUEUES(NUM_QUEUES)
  ) u_reserve_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .reserve_write   (reserve_write),
      .tail_write      (tail_write),
      .write_queue     (write_queue),
      .write_value     (csr_admission_reserve_value),
      .write_reserve   (write_reserve),
      .write_used_after(write_used_after),
      .write_owed_after(write_owed_after),
      .free_change     (free_change),
      .free_queue      (free_queue),
      .free_reserve    (free_reserve),
      .free_used_after (free_used_after),
      .free_owed_after (free_owed_after),
      .slot_change     (slot_change),
      .slot_queue      (slot_charge_queue),
      .slot_reserve    (release_reserve),
      .slot_used_after (slot_used_after),
      .slot_owed_after (slot_owed_after),
      .flight_others   (flight_others),
      .flight_slot     (flight_slot),
      .slot_port       (slot_port),
      .raise           (reserve_raise),
      .shortfall_carry (shortfall_carry),
      .shortfall_add_d1(shortfall_add_d1),
      .shortfall_clear (shortfall_clear),
      .write_valid_d1  (write_valid_d1),
      .write_queue_d1  (write_queue_d1),
      .write_old_d1    (write_old_d1),
      .write_value_d1  (write_value_d1)
  );

  // ENTRIES
  mlw_admission_entries #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_QUEUES(NUM_QUEUES),
      .HELD_RESET(HELD_RESET)
  ) u_entries (
      .clk               (clk),
      .rst_n             (rst_n),
      .queue_free_entries(queue_free_entries),
      .queue_frames      (queue_frames),
      .pending_frames    (pending_frames),
      .csr_reserve       (csr_reserve),
      .first_written     (first_written),
      .frame_released    (frame_released),
      .accepted          (accepted),
      .accepted_reserved (accepted_reserved),
      .released_copies   (slot_copies),
      .released_within   (released_within),
      .append_valid      (replicator_queue_append_valid),
      .dequeue_done      (queue_egress_response_valid && queue_egress_response_done),
      .dequeue_queue     (queue_egress_response_queue[QUEUE_INDEX_W-1:0]),
      .pushout_done      (queue_admission_response_valid && queue_admission_response_done),
      .pushout_queue     (queue_admission_response_queue[QUEUE_INDEX_W-1:0]),
      .write_valid_d1    (write_valid_d1),
      .write_queue_d1    (write_queue_d1),
      .write_old_d1      (write_old_d1),
      .write_value_d1    (write_value_d1),
      .free_levels       (free_levels),
      .shared_levels     (shared_levels),
      .accepted_before   (accepted_before),
      .shared_entries    (shared_entries),
      .held_entries      (admission_csr_held_entries)
  );

  // ENTRY DEMAND
  // The engine compares shared entries with the burst headroom only for a frame period after a
  // first cell had a copy refused for want of an entry. Otherwise the entries it sees are raised
  // by the difference, so a large RESERVE that also leaves few shared entries does not start
  // pushouts that the cell pool does not need.
  count_t trigger_entries;

  assign trigger_entries = shared_entries + ((demand_q != '0) ? '0 :
      count_t'(HEADROOM_ENTRIES_RISE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demand_q <= '0;
    end else if (entry_refused) begin
      demand_q <= DEMAND_W'(MIN_FRAME_CYCLES);
    end else if (demand_q != '0) begin
      demand_q <= demand_q - 1'b1;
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
      .shared_entries   (trigger_entries),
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
      .pushout_counted  (queue_admission_pushout_counted),
      .promised_cells   (promised_cells),
      .pushout_issue    (pushout_issue)
  );

  assign admission_queue_pushout_queue = queue_id_t'(pushout_queue);

  // STATUS
  // HELD_CELLS shows the sum of two cycles earlier, as HELD_ENTRIES does.
  localparam logic [HELD_W-1:0] COUNT_LIMIT = HELD_W'({COUNT_W{1'b1}});

  assign admission_csr_held_cells = (held_cells_d2 > COUNT_LIMIT) ? '1 : count_t'(held_cells_d2);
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
          replicator_queue_append_queue,
          queue_admission_response_queue,
          queue_egress_response_queue,
          csr_admission_reserve_queue,
          queue_admission_free_record,
          promised_cells,
          pushout_issue
      };

endmodule
