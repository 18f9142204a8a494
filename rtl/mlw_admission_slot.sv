// Write-slot decision of the admission engine and the frame in flight on each ingress port.
module mlw_admission_slot
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned CLASS_INDEX_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int unsigned QUEUE_INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned HELD_W = COUNT_W + QUEUE_INDEX_W,
    localparam int unsigned OWED_W = $clog2(NUM_PORTS * MAX_FRAME_CELLS + 1),
    localparam int unsigned RANK_W = $clog2(NUM_PORTS + 1)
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

    // QUEUE TESTS
    input logic [NUM_QUEUES-1:0] queue_at_limit,
    input logic [NUM_QUEUES-1:0] queue_entry_reserved,
    input logic [NUM_QUEUES-1:0] queue_entry_within,
    input logic [NUM_QUEUES-1:0] queue_open,
    input logic [NUM_QUEUES-1:0] queue_room,

    // POOLS
    input count_t buffer_free_cells,
    input logic [HELD_W-1:0] held_cells,
    input logic shared_any,
    input logic shared_above_headroom,
    input logic raised_room,
    input logic [2*NUM_PORTS-1:0] free_levels,
    input logic [2*NUM_PORTS-1:0] shared_levels,
    input logic [RANK_W-1:0] accepted_before,  // copies accepted by the slot just before
    input logic max_key_positive,
    input logic csr_pushout_enable,
    input logic replicator_admission_release_valid,
    input logic replicator_admission_release_protected,

    // RESERVE WRITES
    input logic [QUEUE_INDEX_W-1:0] write_queue,
    input logic [HELD_W-1:0] shortfall_carry,
    input logic [HELD_W-1:0] shortfall_add_d1,
    input logic shortfall_clear,
    output logic write_charge_hit,  // the slot charges the queue being written
    input logic [QUEUE_INDEX_W-1:0] free_queue,
    output logic free_charge_hit,  // the slot charges the free record's queue
    output logic slot_change,  // the slot port's frame in flight moves on

    // DROP STATISTICS
    output logic admission_csr_drop_valid,
    output class_id_t admission_csr_drop_class,
    output port_map_t admission_csr_drop_copies,

    // EVENTS OF THIS CYCLE
    output logic cell_written,
    output logic first_written,
    output logic frame_released,
    output logic cell_charged,
    output logic owed_leaving,
    output logic owed_entering,
    output logic entry_refused,
    output logic [NUM_PORTS-1:0] accepted,
    output logic [NUM_PORTS-1:0] accepted_reserved,  // accepted inside their entry reserve
    output logic [NUM_PORTS-1:0] released_within,  // dropped at or below their entry reserve
    output logic [NUM_PORTS-1:0] frame_copies,
    output logic [CLASS_INDEX_W-1:0] frame_class,
    output logic [QUEUE_INDEX_W-1:0] frame_charge_queue,
    output frame_cells_t rest_before,
    output frame_cells_t rest_owed_after,  // exempt frame: 32 less its written cells

    // FRAMES IN FLIGHT
    output logic [PORT_INDEX_W-1:0] slot_port,
    output logic [QUEUE_INDEX_W-1:0] slot_charge_queue,  // frame in flight on the slot port
    output frame_cells_t slot_charged,
    output frame_cells_t slot_written,
    output logic [NUM_PORTS-1:0] slot_copies,
    output logic [NUM_PORTS-1:0] flight_others,  // after this cycle, slot port left out
    output logic flight_slot
);

  localparam int unsigned PROTECTED_CLASS = NUM_CLASSES - 1;
  localparam int unsigned SLOT_COUNT_W = $clog2(REPLICATOR_DEPTH + 1);
  localparam int unsigned NEED_W = FRAME_CELLS_W + PORT_INDEX_W + 1;
  localparam int unsigned FIFO_PROTECTED = 1;
  localparam int unsigned FIFO_OTHER = 0;
  localparam int unsigned LEVEL_W = $clog2(2 * NUM_PORTS);

  typedef logic [PORT_INDEX_W-1:0] port_index_t;
  typedef logic [CLASS_INDEX_W-1:0] class_index_t;
  typedef logic [QUEUE_INDEX_W-1:0] queue_index_t;
  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;
  typedef logic [NEED_W-1:0] need_t;
  typedef logic [OWED_W-1:0] owed_t;
  typedef logic [HELD_W-1:0] held_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [LEVEL_W-1:0] level_t;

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

  // Values of the look-ahead cell that depend only on the cell and its port's frame in flight
  typedef struct packed {
    frame_state_t frame;
    logic [NUM_CLASSES-1:0] class_select;
    frame_cells_t charged_before;
    frame_cells_t written_after;
    frame_cells_t rest_before;
    frame_cells_t rest_owed_after;  // exempt frame: 32 less its written cells
    frame_cells_t rest_shared_after;  // other frame, before this cell's charge
  } prepared_t;

  function automatic queue_index_t queue_of(int unsigned port, class_index_t class_index);
    return queue_index_t'(port * NUM_CLASSES) + queue_index_t'(class_index);
  endfunction

  function automatic held_t add_saturated(held_t total, held_t amount);
    logic [HELD_W:0] sum;
    sum = {1'b0, total} + {1'b0, amount};
    return sum[HELD_W] ? '1 : sum[HELD_W-1:0];
  endfunction

  // A first cell charges the class queue of its lowest accepted port. The decode avoids a
  // compare behind the lowest-port select.
  function automatic logic slot_charges(logic first, logic [NUM_PORTS-1:0] ports,
                                        logic [NUM_CLASSES-1:0] classes, queue_index_t frame_queue,
                                        queue_index_t queue);
    if (first) begin
      return ports[port_index_t'(queue>>CLASS_INDEX_W)] && classes[class_index_t'(queue)];
    end
    return frame_queue == queue;
  endfunction

  // Rest of a maximum frame. An exempt frame still owes its charge queue the rest of a maximum
  // frame. Any other frame may still take the rest of a maximum frame from shared free, and its
  // charged cells count as taken from shared too, because they may use reserve that an exempt
  // frame is owed.
  function automatic frame_cells_t rest_of(logic exempt, frame_cells_t written,
                                           frame_cells_t charged);
    return frame_cells_t'(MAX_FRAME_CELLS) - written + (exempt ? '0 : charged);
  endfunction

  // STATE
  frame_state_t [NUM_PORTS-1:0] frame_q;
  prepared_t prepared_q;
  slot_count_t [1:0] fifo_slots_q;
  need_t shared_rest_q;
  owed_t owed_total_q;
  held_t tail_need_q;  // 32 + shared_rest + shortfall, less the written queue's old shortfall

  // SLOT
  slot_cell_t slot_cell;
  logic slot_fired;
  logic [NUM_CLASSES-1:0] class_select;
  logic [NUM_PORTS-1:0] charge_select;  // lowest accepted port of a first cell
  class_index_t cell_class;
  frame_state_t slot_frame;
  rank_t [NUM_PORTS-1:0] rank_all;  // candidates on lower ports
  rank_t [NUM_PORTS-1:0] rank_outside;
  logic [NUM_PORTS-1:0] requested;
  logic [NUM_PORTS-1:0] at_limit;
  logic [NUM_PORTS-1:0] entry_reserved;
  logic [NUM_PORTS-1:0] entry_within;
  logic [NUM_PORTS-1:0] copy_open;
  logic [NUM_PORTS-1:0] copy_room;
  logic [NUM_PORTS-1:0] candidate;
  logic [NUM_PORTS-1:0] outside;
  logic [NUM_PORTS-1:0] refused;
  logic fifo_room;
  logic free_any;
  logic reserves_backed;
  logic in_reserve_first;
  queue_index_t charge_first;
  logic exempt_first;
  logic [PORT_INDEX_W-1:0] charge_port;
  held_t tail_need;
  logic [HELD_W:0] held_need;
  logic tail_room;
  logic decide_write;
  logic charge_now;
  frame_cells_t charged_before;
  frame_cells_t charged_plus;
  frame_cells_t frame_charged;
  frame_cells_t frame_written;
  logic frame_exempt;
  frame_cells_t rest_shared_after;
  logic rest_after_valid;

  // LOOK-AHEAD
  // The port of the look-ahead cell has no other cell in the slot, and its frame state changes
  // only when that cell fires, so these values stay exact until the cell is decided.
  slot_cell_t look_cell;
  port_index_t look_port;
  frame_state_t look_frame;
  prepared_t look;

  assign look_cell  = ingress_admission_cell_s0;
  assign look_port  = look_cell.port[PORT_INDEX_W-1:0];
  assign look_frame = frame_q[look_port];

  always_comb begin
    look.frame = look_frame;
    for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      look.class_select[class_index] =
          (look_cell.class_id[CLASS_INDEX_W-1:0] == class_index_t'(class_index));
    end
    look.charged_before = look_cell.first ? '0 : look_frame.charged;
    look.written_after = look_cell.first ? frame_cells_t'(1) : look_frame.written + 1'b1;
    look.rest_before = rest_of(look_frame.exempt, look_frame.written, look_frame.charged);
    look.rest_owed_after = rest_of(1'b1, look.written_after, look.charged_before);
    look.rest_shared_after = rest_of(1'b0, look.written_after, look.charged_before);
  end

  // verilator lint_off UNUSEDSIGNAL
  logic prepared_exact;  // read by the checker
  // verilator lint_on UNUSEDSIGNAL
  assign prepared_exact = (prepared_q.frame == frame_q[slot_port]) &&
      (prepared_q.class_select == (NUM_CLASSES'(1) << cell_class));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepared_q <= '0;
    end else if (ingress_admission_advance_s0 && ingress_admission_valid_s0) begin
      prepared_q <= look;
    end
  end

  assign slot_cell = ingress_admission_cell_s1;
  assign slot_port = slot_cell.port[PORT_INDEX_W-1:0];
  assign cell_class = slot_cell.class_id[CLASS_INDEX_W-1:0];
  assign slot_frame = prepared_q.frame;
  assign slot_charge_queue = slot_frame.charge_queue;
  assign slot_charged = slot_frame.charged;
  assign slot_written = slot_frame.written;
  assign slot_copies = slot_frame.copies;
  assign slot_fired = ingress_admission_valid_s1 && ingress_admission_fire_s1;
  assign free_any = (buffer_free_cells != '0);

  // SLOT COLUMN
  // The slot reads the queues of the cell's class on every port. A later cell carries the class of
  // its frame, so the column also holds the charge queue of the frame in flight.
  always_comb begin
    class_select = prepared_q.class_select;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      requested[port] = slot_cell.destinations[port];
      at_limit[port] = |(queue_at_limit[port*NUM_CLASSES+:NUM_CLASSES] & class_select);
      entry_reserved[port] = |(queue_entry_reserved[port*NUM_CLASSES+:NUM_CLASSES] & class_select);
      entry_within[port] = |(queue_entry_within[port*NUM_CLASSES+:NUM_CLASSES] & class_select);
      copy_open[port] = |(queue_open[port*NUM_CLASSES+:NUM_CLASSES] & class_select);
      copy_room[port] = |(queue_room[port*NUM_CLASSES+:NUM_CLASSES] & class_select);
    end
  end

  // FIRST CELL: COPIES
  assign fifo_room = (cell_class == class_index_t'(PROTECTED_CLASS)) ?
      (fifo_slots_q[FIFO_PROTECTED] < slot_count_t'(REPLICATOR_DEPTH)) :
      (fifo_slots_q[FIFO_OTHER] < slot_count_t'(REPLICATOR_DEPTH));
  assign candidate = requested & ~at_limit & {NUM_PORTS{fifo_room}};
  assign outside = candidate & ~entry_reserved;

  // Earlier copies of the same frame use up entries too, so each copy is ranked among the
  // frame's candidates and may take only what is left after those ranked below it. The ranks are
  // parallel prefix sums, and the copies of the slot just before are added to the rank to select
  // the entry level, so no count of them meets a wide compare here.
  always_comb begin
    rank_all = '0;
    rank_outside = '0;
    for (int unsigned port = 1; port < NUM_PORTS; port++) begin
      rank_all[port] = rank_t'(candidate[port-1]);
      rank_outside[port] = rank_t'(outside[port-1]);
    end
    for (int unsigned span = 1; span < NUM_PORTS; span = span * 2) begin
      for (int unsigned port = NUM_PORTS - 1; port >= span; port--) begin
        rank_all[port] = rank_all[port] + rank_all[port-span];
        rank_outside[port] = rank_outside[port] + rank_outside[port-span];
      end
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      level_t free_level;
      level_t shared_level;
      free_level = level_t'(rank_all[port]) + level_t'(accepted_before);
      shared_level = level_t'(rank_outside[port]) + level_t'(accepted_before);
      accepted[port] = candidate[port] && free_levels[free_level] &&
          (entry_reserved[port] || shared_levels[shared_level]);
    end
  end

  assign refused = requested & ~accepted;
  assign accepted_reserved = accepted & entry_reserved;
  assign released_within = slot_frame.copies & entry_within;
  assign in_reserve_first = (accepted != '0) && ((accepted & ~copy_open) == '0);

  // The lowest accepted port is found with a prefix OR, in log2(NUM_PORTS) levels.
  always_comb begin
    logic [NUM_PORTS-1:0] below;
    below = accepted << 1;
    for (int unsigned span = 1; span < NUM_PORTS; span = span * 2) begin
      below = below | (below << span);
    end
    charge_select = accepted & ~below;
    for (int unsigned bit_index = 0; bit_index < PORT_INDEX_W; bit_index++) begin
      logic [NUM_PORTS-1:0] ports_with_bit;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        ports_with_bit[port] = port[bit_index];
      end
      charge_port[bit_index] = |(charge_select & ports_with_bit);
    end
    charge_first = queue_of(int'(charge_port), cell_class);
    exempt_first = in_reserve_first && ((charge_select & copy_room) != '0) && reserves_backed;
  end

  // TAIL-DROP ROOM
  // The need is kept in a register, and in the cycle after a RESERVE write only the written
  // queue's new shortfall is added to it. It needs no saturation, because no queue's shortfall
  // exceeds the rests of NUM_PORTS frames.
  assign tail_need = tail_need_q + shortfall_add_d1;
  assign held_need = {1'b0, held_cells} + {1'b0, tail_need};
  assign tail_room = {1'b0, HELD_W'(buffer_free_cells)} >= held_need;

  // A frame is exempt only while free covers a maximum frame and what every frame in flight may
  // still take. Reserve alone is not enough after a raise at a full buffer, where free can fall
  // below held and exempt frames on different queues would compete for the same free cells.
  assign reserves_backed = {1'b0, HELD_W'(buffer_free_cells)} >= {1'b0, add_saturated(
      tail_need, HELD_W'(owed_total_q)
  )};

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
      end else if (shared_any) begin
        decide_write = shared_above_headroom || max_key_positive;
      end
    end else if (slot_frame.active) begin
      if (slot_frame.in_reserve && queue_open[slot_frame.charge_queue] && free_any) begin
        decide_write = 1'b1;
        charge_now   = 1'b1;
      end else if (slot_frame.exempt && !csr_pushout_enable) begin
        // Free still counts the rest of an exempt frame after a RESERVE write lowers its charge
        // queue below what the frame is owed, so it is written from free and not shared free.
        decide_write = free_any;
      end else begin
        decide_write = raised_room;
      end
    end
  end

  assign frame_copies = slot_cell.first ? accepted : slot_frame.copies;
  assign frame_class = slot_cell.first ? cell_class : slot_frame.class_index;
  assign frame_charge_queue = slot_cell.first ? charge_first : slot_frame.charge_queue;
  assign charged_before = prepared_q.charged_before;
  assign charged_plus = charged_before + 1'b1;
  assign frame_charged = charge_now ? charged_plus : charged_before;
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
  assign cell_charged = cell_written && charge_now;
  assign entry_refused = slot_fired && slot_cell.first && !slot_cell.error &&
      ((candidate & ~accepted) != '0);

  // REST OF A MAXIMUM FRAME
  assign frame_written = prepared_q.written_after;
  assign rest_before = prepared_q.rest_before;
  assign rest_owed_after = prepared_q.rest_owed_after;
  assign rest_shared_after = prepared_q.rest_shared_after;
  assign rest_after_valid = cell_written && !slot_cell.last;
  assign owed_leaving = slot_fired && slot_frame.active && slot_frame.exempt;
  assign owed_entering = rest_after_valid && frame_exempt;

  assign write_charge_hit = slot_charges(
      slot_cell.first, charge_select, class_select, slot_frame.charge_queue, write_queue
  );
  assign free_charge_hit = slot_charges(
      slot_cell.first, charge_select, class_select, slot_frame.charge_queue, free_queue
  );
  assign slot_change = slot_fired && slot_frame.active;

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

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      flight_others[port] = frame_q[port].active && (port_index_t'(port) != slot_port);
    end
  end

  // After a decision prepared_q still describes the slot port before its last cell, until the next
  // cell advances, so a cycle without a decision reads the port's own entry.
  assign flight_slot = slot_fired ? (cell_written && !slot_cell.last) : frame_q[slot_port].active;

  // RESTS OF FRAMES IN FLIGHT
  need_t shared_rest_left;
  need_t shared_rest_kept;
  need_t shared_rest_charged;
  owed_t owed_total_left;
  owed_t owed_total_entered;

  assign shared_rest_left = shared_rest_q -
      ((slot_frame.active && !slot_frame.exempt) ? need_t'(rest_before) : '0);
  assign shared_rest_kept = shared_rest_left + need_t'(rest_shared_after);
  assign shared_rest_charged = shared_rest_kept + 1'b1;
  assign owed_total_left = owed_total_q - (owed_leaving ? owed_t'(rest_before) : '0);
  assign owed_total_entered = owed_total_left + owed_t'(rest_owed_after);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_rest_q <= '0;
    end else if (cell_written || frame_released) begin
      shared_rest_q <= !(rest_after_valid && !frame_exempt) ? shared_rest_left :
          charge_now ? shared_rest_charged : shared_rest_kept;
    end
  end

  // The need has each outcome of the slot summed ahead too, with and without the shortfall.
  held_t tail_kept_base;
  held_t tail_cleared_base;
  held_t [3:0] tail_kept;
  held_t [3:0] tail_cleared;
  logic [1:0] rest_outcome;

  localparam int unsigned REST_UNCHANGED = 0;
  localparam int unsigned REST_LEFT = 1;
  localparam int unsigned REST_KEPT = 2;
  localparam int unsigned REST_CHARGED = 3;

  assign tail_kept_base = HELD_W'(MAX_FRAME_CELLS) + shortfall_carry;
  assign tail_cleared_base = HELD_W'(MAX_FRAME_CELLS);
  assign tail_kept[REST_UNCHANGED] = tail_kept_base + HELD_W'(shared_rest_q);
  assign tail_kept[REST_LEFT] = tail_kept_base + HELD_W'(shared_rest_left);
  assign tail_kept[REST_KEPT] = tail_kept_base + HELD_W'(shared_rest_kept);
  assign tail_kept[REST_CHARGED] = tail_kept_base + HELD_W'(shared_rest_charged);
  assign tail_cleared[REST_UNCHANGED] = tail_cleared_base + HELD_W'(shared_rest_q);
  assign tail_cleared[REST_LEFT] = tail_cleared_base + HELD_W'(shared_rest_left);
  assign tail_cleared[REST_KEPT] = tail_cleared_base + HELD_W'(shared_rest_kept);
  assign tail_cleared[REST_CHARGED] = tail_cleared_base + HELD_W'(shared_rest_charged);

  assign rest_outcome = !(cell_written || frame_released) ? 2'(REST_UNCHANGED) :
      !(rest_after_valid && !frame_exempt) ? 2'(REST_LEFT) :
      charge_now ? 2'(REST_CHARGED) : 2'(REST_KEPT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_need_q <= HELD_W'(MAX_FRAME_CELLS);
    end else begin
      tail_need_q <= shortfall_clear ? tail_cleared[rest_outcome] : tail_kept[rest_outcome];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_total_q <= '0;
    end else if (owed_leaving || owed_entering) begin
      owed_total_q <= owed_entering ? owed_total_entered : owed_total_left;
    end
  end

  // REPLICATOR SLOTS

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

  // Fill is for the cell buffer, and the look-ahead cell is read only for its port, class and
  // first flag
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_fields = ^{slot_cell.fill, look_cell};

endmodule
