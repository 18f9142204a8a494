// Surroundings, reference model and scoreboard for one build of the admission engine.
module mlw_admission_env
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned NUM_CELLS = 4096,
    parameter bit EXACT_VICTIM = 1'b0,
    parameter string BUILD = "v16"
);
  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int PROTECTED = NUM_CLASSES - 1;
  localparam int CLOCK_HALF = 5;

  typedef mlw_admission_model#(NUM_PORTS, NUM_CLASSES, NUM_CELLS, EXACT_VICTIM) model_t;

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic ingress_admission_valid_s0;
  slot_cell_t ingress_admission_cell_s0;
  logic ingress_admission_advance_s0;
  logic ingress_admission_valid_s1;
  slot_cell_t ingress_admission_cell_s1;
  logic ingress_admission_fire_s1;
  logic admission_ingress_write_s1;
  logic admission_ingress_drop_s1;
  port_map_t admission_ingress_copies_s1;
  charge_t admission_ingress_charge_s1;
  count_t buffer_free_cells;
  count_t queue_free_entries;
  count_t [NUM_QUEUES-1:0] queue_frames;
  count_t [NUM_QUEUES-1:0] queue_length;
  entry_desc_t [NUM_QUEUES-1:0] queue_head;
  logic [NUM_QUEUES-1:0] queue_head_valid;
  logic replicator_queue_append_valid;
  queue_id_t replicator_queue_append_queue;
  frame_desc_t replicator_queue_append_frame;
  logic replicator_admission_release_valid;
  logic replicator_admission_release_protected;
  logic queue_admission_free_valid;
  frame_record_t queue_admission_free_record;
  logic queue_admission_pushout_counted;
  logic queue_admission_pushout_ready;
  logic admission_queue_pushout_valid;
  queue_id_t admission_queue_pushout_queue;
  logic queue_admission_response_valid;
  logic queue_admission_response_done;
  queue_id_t queue_admission_response_queue;
  frame_desc_t queue_admission_response_frame;
  logic queue_egress_response_valid;
  logic queue_egress_response_done;
  queue_id_t queue_egress_response_queue;
  count_t [NUM_CLASSES-1:0] csr_class_limit;
  count_t [NUM_QUEUES-1:0] csr_reserve;
  logic csr_admission_reserve_valid;
  queue_id_t csr_admission_reserve_queue;
  count_t csr_admission_reserve_value;
  logic csr_pushout_enable;
  count_t admission_csr_held_cells;
  count_t admission_csr_held_entries;
  queue_id_t admission_csr_max_queue;
  count_t admission_csr_max_key;
  logic admission_csr_drop_valid;
  class_id_t admission_csr_drop_class;
  port_map_t admission_csr_drop_copies;

  mlw_admission #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CLASSES (NUM_CLASSES),
      .NUM_CELLS   (NUM_CELLS),
      .EXACT_VICTIM(EXACT_VICTIM)
  ) u_dut (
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
      .buffer_free_cells                     (buffer_free_cells),
      .queue_free_entries                    (queue_free_entries),
      .queue_frames                          (queue_frames),
      .queue_length                          (queue_length),
      .queue_head                            (queue_head),
      .queue_head_valid                      (queue_head_valid),
      .replicator_queue_append_valid         (replicator_queue_append_valid),
      .replicator_queue_append_queue         (replicator_queue_append_queue),
      .replicator_queue_append_frame         (replicator_queue_append_frame),
      .replicator_admission_release_valid    (replicator_admission_release_valid),
      .replicator_admission_release_protected(replicator_admission_release_protected),
      .queue_admission_free_valid            (queue_admission_free_valid),
      .queue_admission_pushout_counted          (queue_admission_pushout_counted),
      .queue_admission_free_record           (queue_admission_free_record),
      .queue_egress_response_valid           (queue_egress_response_valid),
      .queue_egress_response_done            (queue_egress_response_done),
      .queue_egress_response_queue           (queue_egress_response_queue),
      .queue_admission_pushout_ready         (queue_admission_pushout_ready),
      .admission_queue_pushout_valid         (admission_queue_pushout_valid),
      .admission_queue_pushout_queue         (admission_queue_pushout_queue),
      .queue_admission_response_valid        (queue_admission_response_valid),
      .queue_admission_response_done         (queue_admission_response_done),
      .queue_admission_response_queue        (queue_admission_response_queue),
      .queue_admission_response_frame        (queue_admission_response_frame),
      .csr_class_limit                       (csr_class_limit),
      .csr_reserve                           (csr_reserve),
      .csr_admission_reserve_valid           (csr_admission_reserve_valid),
      .csr_admission_reserve_queue           (csr_admission_reserve_queue),
      .csr_admission_reserve_value           (csr_admission_reserve_value),
      .csr_pushout_enable                    (csr_pushout_enable),
      .admission_csr_held_cells              (admission_csr_held_cells),
      .admission_csr_held_entries            (admission_csr_held_entries),
      .admission_csr_max_queue               (admission_csr_max_queue),
      .admission_csr_max_key                 (admission_csr_max_key),
      .admission_csr_drop_valid              (admission_csr_drop_valid),
      .admission_csr_drop_class              (admission_csr_drop_class),
      .admission_csr_drop_copies             (admission_csr_drop_copies)
  );

  // TEST KNOBS
  string test_name;
  int test_cycles;
  int load_percent;
  int buffer_ready_percent;
  int append_percent;
  int drain_percent;
  int error_percent;
  int multicast_percent;
  int protected_percent;
  int frame_cells_min;
  int frame_cells_max;
  int reserve_write_percent;
  int reserve_max;
  int reserve_min;
  int reserve_start;
  bit reserve_meets_update;
  bit reserve_raise_only;
  bit reserve_cut_only;
  int reserve_repeat_percent;
  int limit_min;
  int limit_max;
  int entry_pool;
  int pushout_ready_percent;
  int head_stall_percent;
  int enable_toggle_percent;
  bit pushout_enable_start;
  int quiet_every;
  int quiet_length;
  int reset_at;
  int hot_queues;
  bit single_destination;  // every frame goes to queue 0
  bit broadcast;  // a multicast frame goes to every port
  bit copy_pair;  // a multicast frame goes to ports 0 and 1 in class 0
  bit reserve_meets_slot;
  int reset_every;
  int preload_cells;
  int protected_reserve;
  bit dequeue_meets_pushout;
  int limit_every;

  // SURROUNDINGS STATE
  typedef struct {
    int cells;
    int planned;
    int released;
    int charge_target;
    int charge_cells;
  } frame_entry_t;

  typedef struct {
    int id;
    int cells;
    int class_index;
    bit [15:0] copies;
  } completed_t;

  typedef struct {
    int id;
    int cells;
    bit multicast;
  } copy_t;

  typedef struct {
    int due;
    int id;
    bit pushout;
    bit freed;
  } release_t;

  model_t model;
  int cycle;
  int next_frame_id;
  int port_cells[NUM_PORTS];
  int port_sent[NUM_PORTS];
  int port_class[NUM_PORTS];
  int port_error_at[NUM_PORTS];
  int port_id[NUM_PORTS];
  bit [15:0] port_destinations[NUM_PORTS];
  bit slot_busy;
  int slot_port;
  bit look_busy;  // a cell waits in the look-ahead stage
  int look_port;
  bit advance_now;
  int round_robin;
  frame_entry_t frame_table[int];
  completed_t replicator_fifo[2][$];
  copy_t queue_list[NUM_QUEUES][$];
  int queue_cells[NUM_QUEUES];
  bit head_stall[NUM_QUEUES];
  int free_cells;
  int entries_in_queues;
  release_t release_pipe[$];
  int last_release_due;
  int class_limit[NUM_CLASSES];
  int reserve[NUM_QUEUES];
  int write_queue;
  int write_value;
  int last_cut_queue;
  int configure_queue[$];
  int configure_value[$];
  bit pushout_enable;
  bit response_next;
  bit response_next_done;
  int response_next_queue;
  copy_t response_next_copy;
  int dequeue_queue;
  int dequeue_response_queue;
  int append_fifo;
  bit quiet;
  int same_cycle_rewrites;
  int last_copies_pushed;  // multicast frames freed by a pushout release
  int stable_cycles;
  int stable_checks;
  int previous_keys[NUM_QUEUES];
  int mismatches;
  int next_reset;

  // CLOCK
  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int ones(bit [15:0] mask);
    int total = 0;
    for (int port = 0; port < NUM_PORTS; port++) total += mask[port];
    return total;
  endfunction

  function automatic void fail(string reason);
    $display("RESULT %s FAIL %s", test_name, reason);
    $fatal(1, "%s", reason);
  endfunction

  // CONFIGURATION PER TEST
  function automatic void configure();
    test_cycles = (NUM_QUEUES > 64) ? 6000 : (NUM_QUEUES > 8) ? 8000 : 12000;
    load_percent = 40;
    buffer_ready_percent = 90;
    append_percent = 80;
    drain_percent = 30;
    error_percent = 3;
    multicast_percent = 20;
    protected_percent = 15;
    frame_cells_min = 1;
    frame_cells_max = (NUM_CELLS >= 1024) ? 32 : 6;
    reserve_write_percent = 1;
    reserve_max = (NUM_CELLS >= 1024) ? 64 : 4;
    reserve_min = 0;
    reserve_start = 0;
    reserve_meets_update = 0;
    reserve_raise_only = 0;
    reserve_cut_only = 0;
    reserve_repeat_percent = 0;
    limit_min = NUM_CELLS / 4;
    limit_max = NUM_CELLS;
    entry_pool = NUM_CELLS;
    pushout_ready_percent = 90;
    head_stall_percent = 20;
    enable_toggle_percent = 0;
    pushout_enable_start = 1;
    quiet_every = 0;
    quiet_length = 0;
    reset_at = -1;
    hot_queues = 0;
    preload_cells = 0;
    protected_reserve = NUM_CELLS / (8 * NUM_PORTS);
    dequeue_meets_pushout = 0;
    limit_every = 0;
    single_destination = 0;
    broadcast = 0;
    copy_pair = 0;
    reserve_meets_slot = 0;
    reset_every = 0;
    case (test_name.substr(
        0, test_name.len() - BUILD.len() - 2
    ))
      "refusal": begin
        limit_min = (NUM_CELLS >= 1024) ? 2 : 3;
        limit_max = (NUM_CELLS >= 1024) ? 12 : 16;
        entry_pool = (NUM_CELLS >= 1024) ? 160 : 32;
        append_percent = (NUM_CELLS >= 1024) ? 10 : 2;
        drain_percent = 60;
        multicast_percent = (NUM_CELLS >= 1024) ? 50 : 20;
        frame_cells_max = (NUM_CELLS >= 1024) ? 4 : 1;
        preload_cells = (NUM_CELLS >= 1024) ? 400 : 0;
        limit_every = 1000;
        if (NUM_CELLS < 1024) test_cycles = 30000;
      end
      "reserve": begin
        reserve_max = (NUM_CELLS >= 1024) ? 48 : 8;
        reserve_write_percent = 5;
        drain_percent = 10;
        load_percent = 60;
      end
      "write_rule": begin
        load_percent = 80;
        drain_percent = 5;
        pushout_ready_percent = 30;
        enable_toggle_percent = 2;
        preload_cells = NUM_CELLS - NUM_CELLS / 16;
      end
      "tail_drop": begin
        pushout_enable_start = 0;
        reserve_write_percent = 0;
        reserve_max = 0;
        load_percent = 80;
        drain_percent = 3;
        preload_cells = NUM_CELLS - NUM_CELLS / 16;
        protected_reserve = 0;
      end
      "tail_drop_reserve": begin
        pushout_enable_start = 0;
        reserve_write_percent = 0;
        reserve_max = 0;
        load_percent = 80;
        drain_percent = 3;
        preload_cells = NUM_CELLS - NUM_CELLS / 16;
      end
      "tail_drop_full": begin
        pushout_enable_start = 0;
        reserve_write_percent = 0;
        reserve_max = 0;
        load_percent = 80;
        drain_percent = 5;
        protected_percent = 50;
        multicast_percent = 10;
        error_percent = 0;
        frame_cells_min = frame_cells_max;
        preload_cells = NUM_CELLS - NUM_CELLS / 8;
      end
      "pushout": begin
        load_percent = 80;
        drain_percent = 20;
        multicast_percent = 40;
        pushout_ready_percent = 70;
        head_stall_percent = 40;
        hot_queues = 4;
        preload_cells = NUM_CELLS - NUM_CELLS / 16;
        dequeue_meets_pushout = 1;
      end
      "max": begin
        load_percent = 70;
        drain_percent = 25;
        quiet_every = 1500;
        quiet_length = NUM_QUEUES + 200;
        hot_queues = 6;
        preload_cells = NUM_CELLS / 2;
      end
      "reserve_rewrite": begin
        reserve_write_percent = 30;
        reserve_meets_update = 1;
        reserve_max = (NUM_CELLS >= 1024) ? 120 : 6;
        load_percent = 70;
      end
      "reserve_raise": begin
        pushout_enable_start = 0;
        reserve_write_percent = 4;
        reserve_raise_only = 1;
        reserve_max = NUM_CELLS / 8;
        load_percent = 80;
        drain_percent = 4;
        error_percent = 0;
        frame_cells_min = 16;
        preload_cells = NUM_CELLS - NUM_CELLS / 4;
      end
      "reserve_cut", "reserve_cut_repeat", "reserve_cut_free": begin
        pushout_enable_start = 0;
        reserve_write_percent = 4;
        reserve_cut_only = 1;
        if (test_name.substr(0, 17) == "reserve_cut_repeat") begin
          reserve_write_percent  = 8;
          reserve_repeat_percent = 70;
        end
        if (test_name.substr(0, 15) == "reserve_cut_free") begin
          drain_short_queues = 1;
          test_cycles = 200000;
        end
        reserve_start = 64;
        reserve_min = 0;
        reserve_max = 64;
        load_percent = 80;
        protected_percent = 60;
        multicast_percent = 0;
        error_percent = 0;
        frame_cells_min = frame_cells_max;
        drain_percent = 2;
        preload_cells = NUM_CELLS - NUM_PORTS * reserve_start - NUM_CELLS / 32;
      end
      "random": begin
        load_percent = 60;
        enable_toggle_percent = 1;
        reserve_write_percent = 3;
        reset_at = test_cycles / 2;
        preload_cells = NUM_CELLS - NUM_CELLS / 8;
      end
      "slot_limit": begin
        single_destination = 1;
        frame_cells_min = 1;
        frame_cells_max = 1;
        load_percent = 100;
        buffer_ready_percent = 100;
        error_percent = 0;
        limit_min = 3;
        limit_max = 6;
        append_percent = 60;
        drain_percent = 40;
      end
      "slot_entries": begin
        broadcast = 1;
        multicast_percent = 70;
        load_percent = 100;
        buffer_ready_percent = 100;
        error_percent = 0;
        frame_cells_min = 1;
        frame_cells_max = 2;
        entry_pool = 3 * NUM_PORTS;
        append_percent = 90;
        drain_percent = 60;
      end
      "slot_reserve": begin
        reserve_meets_slot = 1;
        reserve_write_percent = 30;
        reserve_max = (NUM_CELLS >= 1024) ? 8 : 3;
        load_percent = 100;
        frame_cells_min = 1;
        frame_cells_max = (NUM_CELLS >= 1024) ? 8 : 3;
        preload_cells = NUM_CELLS - NUM_CELLS / 8;
      end
      "last_copy": begin
        copy_pair = 1;
        multicast_percent = 60;
        load_percent = 90;
        drain_percent = 4;
        pushout_ready_percent = 90;
        head_stall_percent = 0;
        preload_cells = NUM_CELLS - NUM_CELLS / 16;
        test_cycles = 2 * test_cycles;
      end
      "slot_reset": begin
        reset_every = 400;
        next_reset = 400;
        load_percent = 100;
        frame_cells_min = 2;
        reserve_write_percent = 3;
      end
      default: begin
        if (!configure_shortfall_test() && !configure_hold_test() && !configure_script_test()) begin
          $display("RESULT %s FAIL unknown test", test_name);
          $fatal(1, "unknown test %s", test_name);
        end
      end
    endcase
  endfunction

  // SURROUNDINGS
  // Frame ids stand for first cells, so an id is never handed out while a frame still holds it.
  function automatic int take_frame_id();
    int id;
    bit taken;
    do begin
      id = next_frame_id;
      next_frame_id = (next_frame_id + 1) % (1 << CELL_W);
      taken = frame_table.exists(id);
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_id[port] == id) taken = 1;
      end
    end while (taken);
    return id;
  endfunction

  // Stored unicast frame placed straight into a queue, with no charge
  function automatic void queue_stored_frame(int queue, int cells);
    int id = take_frame_id();
    frame_table[id] = '{
        cells: cells,
        planned: 1,
        released: 0,
        charge_target: 0,
        charge_cells: 0
    };
    queue_list[queue].push_back('{id: id, cells: cells, multicast: 0});
    queue_cells[queue] += cells;
    entries_in_queues++;
    free_cells -= cells;
  endfunction

  function automatic void new_frame(int port);
    port_cells[port] = $urandom_range(frame_cells_max, frame_cells_min);
    port_sent[port] = 0;
    port_id[port] = take_frame_id();
    port_class[port] = chance(protected_percent) ? PROTECTED : $urandom_range(PROTECTED, 0);
    if (hot_queues > 0 && chance(70)) begin
      port_destinations[port] = 16'(1) << $urandom_range(NUM_PORTS - 1, 0) % 2;
      port_class[port] = $urandom_range(hot_queues - 1, 0) % NUM_CLASSES;
      if (port_class[port] == PROTECTED) port_class[port] = 0;
    end else if (copy_pair && chance(multicast_percent)) begin
      port_destinations[port] = 16'b11;
      port_class[port] = 0;
    end else if (chance(multicast_percent)) begin
      port_destinations[port] = 16'($urandom_range(65535, 1)) & 16'((1 << NUM_PORTS) - 1);
      if (port_destinations[port] == 0) port_destinations[port] = 1;
    end else begin
      port_destinations[port] = 16'(1) << $urandom_range(NUM_PORTS - 1, 0);
    end
    port_error_at[port] = chance(error_percent) ? $urandom_range(port_cells[port] - 1, 0) : -1;
    if (single_destination) begin
      port_destinations[port] = 1;
      port_class[port] = 0;
    end else if (broadcast && ones(port_destinations[port]) > 1) begin
      port_destinations[port] = 16'((1 << NUM_PORTS) - 1);
    end
    shape_hold_frame(port);
    shape_script_frame(port);
  endfunction

  function automatic void reset_surroundings();
    next_frame_id = 0;
    for (int port = 0; port < NUM_PORTS; port++) new_frame(port);
    slot_busy   = 0;
    slot_port   = 0;
    last_first_written = 0;
    look_busy   = 0;
    look_port   = 0;
    round_robin = 0;
    frame_table.delete();
    replicator_fifo[0].delete();
    replicator_fifo[1].delete();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_list[queue].delete();
      queue_cells[queue] = 0;
      head_stall[queue] = 0;
      previous_keys[queue] = 0;
    end
    free_cells = NUM_CELLS;
    entries_in_queues = 0;
    release_pipe.delete();
    last_release_due = 0;
    pushout_enable = pushout_enable_start;
    response_next = 0;
    stable_cycles = 0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      class_limit[class_index] = $urandom_range(limit_max, limit_min);
    end
    // RESERVE starts at its reset values, and the test's values are written before any traffic.
    configure_queue.delete();
    configure_value.delete();
    last_cut_queue = -1;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      int wanted = (queue % NUM_CLASSES == PROTECTED) ?
          ((reserve_start > 0) ? reserve_start : protected_reserve) : 0;
      reserve[queue] = (queue % NUM_CLASSES == PROTECTED) ? NUM_CELLS / (8 * NUM_PORTS) : 0;
      if (wanted != reserve[queue]) begin
        configure_queue.push_back(queue);
        configure_value.push_back(wanted);
      end
    end
    reset_hold_test();
    reset_script_test();
    dequeue_response_queue = -1;
    // Frames already queued at the start, admitted outside any reserve
    while (NUM_CELLS - free_cells < preload_cells && entries_in_queues < entry_pool / 2) begin
      int queue = $urandom_range(NUM_QUEUES - 1, 0);
      int cells = $urandom_range(frame_cells_max, 1);
      if (queue % NUM_CLASSES == PROTECTED) queue--;
      if (cells > free_cells) cells = free_cells;
      queue_stored_frame(queue, cells);
    end
    model.reset();
  endfunction

  // Every pushout release is counted in order, and the count is reported whether or not it frees
  // the frame. An egress release is reported only when it frees the frame.
  function automatic void release_copy(int id, bit by_pushout);
    bit freed;
    frame_table[id].released++;
    freed = frame_table[id].released == frame_table[id].planned;
    if (freed && by_pushout && frame_table[id].planned > 1) last_copies_pushed++;
    if (freed || by_pushout) begin
      int due = cycle + $urandom_range(4, 2);
      if (due < last_release_due) due = last_release_due;
      last_release_due = due;
      release_pipe.push_back('{due: due, id: id, pushout: by_pushout, freed: freed});
    end
  endfunction

  // DRIVE THE INPUTS OF ONE CYCLE
  bit append_now;
  copy_t append_copy;
  int append_queue_now;
  bit release_now;
  bit release_protected_now;
  bit free_now;
  bit counted_now;
  int free_id_now;

  function automatic slot_cell_t next_cell(int port);
    slot_cell_t staged;
    staged = '0;
    staged.port = port_id_t'(port);
    staged.first = (port_sent[port] == 0);
    staged.last = (port_sent[port] == port_cells[port] - 1);
    staged.error = (port_sent[port] == port_error_at[port]);
    staged.class_id = class_id_t'(port_class[port]);
    staged.destinations = port_map_t'(port_destinations[port]);
    staged.fill = 7'd64;
    return staged;
  endfunction

  function automatic void drive();
    // write slot, with a look-ahead stage in front of it
    if (!look_busy && !quiet) begin
      for (int offset = 0; offset < NUM_PORTS; offset++) begin
        int port = (round_robin + offset) % NUM_PORTS;
        if (!look_busy && !(slot_busy && port == slot_port) && chance(load_percent) &&
            hold_port_offers(port) && script_port_offers(port)) begin
          look_busy   = 1;
          look_port   = port;
          round_robin = (port + 1) % NUM_PORTS;
        end
      end
    end
    ingress_admission_valid_s0 = look_busy;
    ingress_admission_cell_s0 = next_cell(look_port);
    ingress_admission_advance_s0 = 1'b0;
    ingress_admission_valid_s1 = slot_busy;
    ingress_admission_cell_s1 = next_cell(slot_port);
    ingress_admission_fire_s1 = 1'b0;

    // appends
    append_now = 0;
    release_now = 0;
    append_fifo = replicator_fifo[1].size() > 0 ? 1 : 0;
    if (!quiet && replicator_fifo[append_fifo].size() > 0 && chance(append_percent)) begin
      completed_t head = replicator_fifo[append_fifo][0];
      int destination = 0;
      while (!head.copies[destination]) destination++;
      append_now = 1;
      append_queue_now = destination * NUM_CLASSES + head.class_index;
      append_copy = '{
          id: head.id,
          cells: head.cells,
          multicast: frame_table[head.id].planned > 1
      };
      head.copies[destination] = 0;
      replicator_fifo[append_fifo][0] = head;
      if (head.copies == 0) begin
        release_now = 1;
        release_protected_now = (append_fifo == 1);
      end
      if (entries_in_queues >= entry_pool) fail("append with no free entry");
    end
    replicator_queue_append_valid = append_now;
    replicator_queue_append_queue = queue_id_t'(append_now ? append_queue_now : 0);
    replicator_queue_append_frame = '0;
    if (append_now) begin
      replicator_queue_append_frame.frame = cell_id_t'(append_copy.id);
      replicator_queue_append_frame.cells = frame_cells_t'(append_copy.cells);
      replicator_queue_append_frame.bytes = frame_bytes_t'(append_copy.cells * 64 - 1);
      replicator_queue_append_frame.multicast = append_copy.multicast;
    end
    replicator_admission_release_valid = release_now;
    replicator_admission_release_protected = release_now && release_protected_now;

    // dequeue by the egress, seen only through the queue state
    dequeue_queue = -1;
    if (dequeue_meets_pushout && admission_queue_pushout_valid && chance(60)) begin
      int queue = int'(admission_queue_pushout_queue);
      if (queue_list[queue].size() > 0 && !head_stall[queue]) dequeue_queue = queue;
    end
    if (dequeue_queue < 0 && !quiet && chance(drain_percent)) begin
      int start = $urandom_range(NUM_QUEUES - 1, 0);
      if (copy_pair && chance(40)) start = $urandom_range(1, 0) * NUM_CLASSES;
      for (int offset = 0; offset < NUM_QUEUES; offset++) begin
        int queue = (start + offset) % NUM_QUEUES;
        if (dequeue_queue < 0 && queue_list[queue].size() > 0 && !head_stall[queue]) begin
          dequeue_queue = queue;
        end
      end
    end

    // free records
    counted_now = release_pipe.size() > 0 && release_pipe[0].due <= cycle;
    free_now = counted_now && release_pipe[0].freed;
    queue_admission_free_valid = free_now;
    queue_admission_pushout_counted = counted_now && release_pipe[0].pushout;
    queue_admission_free_record = '0;
    if (free_now) begin
      frame_entry_t entry;
      free_id_now = release_pipe[0].id;
      entry = frame_table[free_id_now];
      queue_admission_free_record.cells = frame_cells_t'(entry.cells);
      queue_admission_free_record.planned = copies_t'(entry.planned);
      queue_admission_free_record.charge.target = queue_id_t'(entry.charge_target);
      queue_admission_free_record.charge.cells = frame_cells_t'(entry.charge_cells);
    end

    // pushout port
    queue_admission_pushout_ready = !quiet && chance(pushout_ready_percent);
    queue_admission_response_valid = response_next;
    queue_admission_response_done = response_next && response_next_done;
    queue_admission_response_queue = queue_id_t'(response_next ? response_next_queue : 0);
    queue_admission_response_frame = '0;
    queue_egress_response_valid = dequeue_response_queue >= 0;
    queue_egress_response_done = dequeue_response_queue >= 0;
    queue_egress_response_queue = queue_id_t'((dequeue_response_queue >= 0) ?
        dequeue_response_queue : 0);
    if (response_next && response_next_done) begin
      queue_admission_response_frame.frame = cell_id_t'(response_next_copy.id);
      queue_admission_response_frame.cells = frame_cells_t'(response_next_copy.cells);
      queue_admission_response_frame.multicast = response_next_copy.multicast;
    end

    // configuration, sometimes on a queue that changes in the same cycle
    // no write is taken while the engine is in reset
    write_queue = -1;
    if (configure_queue.size() > 0 && rst_n) begin
      write_queue = configure_queue.pop_front();
      write_value = configure_value.pop_front();
    end else if (!quiet && chance(reserve_write_percent)) begin
      write_queue = $urandom_range(NUM_QUEUES - 1, 0);
      if (reserve_meets_update && append_now) begin
        write_queue = append_queue_now;
        same_cycle_rewrites++;
      end else if (reserve_meets_update && dequeue_queue >= 0) begin
        write_queue = dequeue_queue;
        same_cycle_rewrites++;
      end
      // the charge queue of the first cell being decided
      if (reserve_meets_slot && slot_busy && ingress_admission_cell_s1.first) begin
        int lowest = 0;
        while (lowest < NUM_PORTS - 1 && !ingress_admission_cell_s1.destinations[lowest]) lowest++;
        write_queue = lowest * NUM_CLASSES + int'(ingress_admission_cell_s1.class_id);
      end
      write_value = $urandom_range(reserve_max, reserve_min);
      if (reserve_raise_only) begin
        if (write_queue % NUM_CLASSES == PROTECTED) write_queue--;
        if (write_value < reserve[write_queue]) write_value = reserve[write_queue];
      end
      if (reserve_cut_only) begin
        write_queue = write_queue - write_queue % NUM_CLASSES + PROTECTED;
        write_value = chance(30) ? reserve_start : $urandom_range(reserve[write_queue], 0);
      end
      // write the last cut queue again, mostly with the value it already holds
      if (reserve_repeat_percent > 0 && last_cut_queue >= 0 && chance(reserve_repeat_percent)) begin
        write_queue = last_cut_queue;
        write_value = chance(80) ? reserve[write_queue] : $urandom_range(reserve[write_queue], 0);
      end
      if (reserve_cut_only && write_value < reserve[write_queue]) last_cut_queue = write_queue;
    end
    drive_shortfall_test();
    drive_hold_test();
    drive_cut_free_test();
    drive_script_test();
    csr_admission_reserve_valid = write_queue >= 0;
    csr_admission_reserve_queue = queue_id_t'((write_queue >= 0) ? write_queue : 0);
    csr_admission_reserve_value = count_t'((write_queue >= 0) ? write_value : 0);
    if (chance(enable_toggle_percent)) pushout_enable = !pushout_enable;
    if (limit_every > 0 && cycle % limit_every == limit_every - 1) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        class_limit[class_index] = $urandom_range(limit_max, limit_min);
      end
    end
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      csr_class_limit[class_index] = count_t'(class_limit[class_index]);
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      csr_reserve[queue] = count_t'(reserve[queue]);
    end
    csr_pushout_enable = pushout_enable;

    // registered state of the other units
    buffer_free_cells  = count_t'(free_cells);
    queue_free_entries = count_t'(entry_pool - entries_in_queues);
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_frames[queue] = count_t'(queue_list[queue].size());
      queue_length[queue] = count_t'(queue_cells[queue]);
      queue_head[queue] = '0;
      queue_head_valid[queue] = queue_list[queue].size() > 0 && !head_stall[queue];
      if (queue_list[queue].size() > 0) begin
        queue_head[queue].frame.frame = cell_id_t'(queue_list[queue][0].id);
        queue_head[queue].frame.cells = frame_cells_t'(queue_list[queue][0].cells);
        queue_head[queue].frame.multicast = queue_list[queue][0].multicast;
      end
    end
  endfunction

  // MODEL INPUTS
  function automatic void load_model();
    model.slot_valid = ingress_admission_valid_s1;
    model.slot_first = ingress_admission_cell_s1.first;
    model.slot_last = ingress_admission_cell_s1.last;
    model.slot_error = ingress_admission_cell_s1.error;
    model.slot_port = int'(ingress_admission_cell_s1.port);
    model.slot_class = int'(ingress_admission_cell_s1.class_id);
    model.slot_destinations = ingress_admission_cell_s1.destinations;
    model.fire = 0;
    model.free_cells = free_cells;
    model.queue_free_entries = entry_pool - entries_in_queues;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      model.frames[queue] = queue_list[queue].size();
      model.length[queue] = queue_cells[queue];
      model.head_valid[queue] = queue_head_valid[queue];
      model.head_cells[queue] = queue_list[queue].size() > 0 ? queue_list[queue][0].cells : 0;
      model.head_multicast[queue] = queue_list[queue].size() > 0 && queue_list[queue][0].multicast;
      model.head_frame[queue] = queue_list[queue].size() > 0 ? queue_list[queue][0].id : -1;
      model.reserve[queue] = reserve[queue];
    end
    model.append_valid = append_now;
    model.append_queue = append_queue_now;
    model.append_cells = append_copy.cells;
    model.replicator_release_valid = release_now;
    model.replicator_release_protected = release_now && release_protected_now;
    model.free_valid = free_now;
    model.free_pushout = counted_now && release_pipe[0].pushout;
    if (free_now) begin
      model.free_record_cells   = frame_table[free_id_now].cells;
      model.free_record_planned = frame_table[free_id_now].planned;
      model.free_charge_target  = frame_table[free_id_now].charge_target;
      model.free_charge_cells   = frame_table[free_id_now].charge_cells;
    end
    model.pushout_ready = queue_admission_pushout_ready;
    model.response_valid = response_next;
    model.response_done = response_next && response_next_done;
    model.response_multicast = response_next_copy.multicast;
    model.response_queue = response_next_queue;
    model.response_cells = response_next_copy.cells;
    model.response_frame = response_next_copy.id;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      model.class_limit[class_index] = class_limit[class_index];
    end
    model.pushout_enable = pushout_enable;
    model.reserve_write_valid = write_queue >= 0;
    model.reserve_write_queue = write_queue;
    model.reserve_write_value = write_value;
  endfunction

  function automatic void compare(string what, int actual, int expected);
    if (actual != expected) begin
      mismatches++;
      $display("cycle %0d: %s is %0d, model expects %0d", cycle, what, actual, expected);
      if (mismatches >= 5) fail($sformatf("%s mismatch at cycle %0d", what, cycle));
    end
  endfunction

  // CHECK ONE CYCLE
  bit written_now;
  bit dropped_now;
  bit pushout_now;
  bit pushout_done_now;
  charge_t charge_now;
  bit [15:0] copies_now;

  // SLOT EVENTS
  // Decisions that depend on the slot just before, or that meet a RESERVE write of their queue
  int limit_after_accept;
  int entries_after_accept;
  int reserve_in_slot;
  int mid_frame_resets;
  bit last_first_written;
  int last_class;
  bit [15:0] last_copies;

  function automatic void count_slot_events();
    bit fired = ingress_admission_valid_s1 && ingress_admission_fire_s1 &&
        !ingress_admission_cell_s1.error;
    bit first = fired && ingress_admission_cell_s1.first;
    bit written = first && admission_ingress_write_s1;
    int cell_class = int'(ingress_admission_cell_s1.class_id);
    bit [15:0] requested = 16'(ingress_admission_cell_s1.destinations);
    if (first && last_first_written && last_class == cell_class &&
        (requested & last_copies) != 0) begin
      if (model.cycle_refused_limit > 0) limit_after_accept++;
      if (model.cycle_refused_entries > 0 && ones(requested) > 1 && written) entries_after_accept++;
    end
    if (written && write_queue >= 0) begin
      int lowest = 0;
      while (lowest < NUM_PORTS - 1 && !admission_ingress_copies_s1[lowest]) lowest++;
      if (write_queue == lowest * NUM_CLASSES + cell_class) reserve_in_slot++;
    end
    last_first_written = written;
    last_class = cell_class;
    last_copies = 16'(admission_ingress_copies_s1);
  endfunction

  task automatic check();
    load_model();
    model.evaluate();
    compare("write", int'(admission_ingress_write_s1),
            int'(ingress_admission_valid_s1 && model.expect_write));
    compare("drop", int'(admission_ingress_drop_s1),
            int'(ingress_admission_valid_s1 && !model.expect_write));
    if (ingress_admission_valid_s1 && model.expect_write) begin
      compare("copies", int'(admission_ingress_copies_s1), int'(model.expect_copies));
      if (ingress_admission_cell_s1.last) begin
        compare("charge queue", int'(admission_ingress_charge_s1.target),
                model.expect_charge_queue);
        compare("charge cells", int'(admission_ingress_charge_s1.cells), model.expect_charge_cells);
      end
    end
    compare("held cells", int'(admission_csr_held_cells), model.expect_held_cells);
    compare("held entries", int'(admission_csr_held_entries), model.expect_held_entries);
    compare("max queue", int'(admission_csr_max_queue), model.expect_max_queue);
    // the raise is internal, and a wrong one shows at the ports only where it cuts a frame
    compare("raise", int'(u_dut.reserve_raise), model.raise);
    compare("max key", int'(admission_csr_max_key), model.expect_max_key);
    compare("pushout valid", int'(admission_queue_pushout_valid), int'(model.expect_pushout_valid));
    if (model.expect_pushout_valid) begin
      compare("pushout queue", int'(admission_queue_pushout_queue), model.expect_pushout_queue);
    end

    // the slot fires on a drop, or on a write with a cell id
    ingress_admission_fire_s1 = ingress_admission_valid_s1 && (admission_ingress_drop_s1 ||
        (admission_ingress_write_s1 && free_cells > 0 && chance(buffer_ready_percent)));
    advance_now = !slot_busy || ingress_admission_fire_s1;
    ingress_admission_advance_s0 = advance_now;
    count_slot_events();
    #1;
    model.fire = ingress_admission_fire_s1;
    model.evaluate_statistics();
    compare("drop valid", int'(admission_csr_drop_valid), int'(model.expect_drop_valid));
    if (model.expect_drop_valid) begin
      compare("drop copies", int'(admission_csr_drop_copies), int'(model.expect_drop_copies));
      compare("drop class", int'(admission_csr_drop_class), model.expect_drop_class);
    end
    written_now = ingress_admission_fire_s1 && admission_ingress_write_s1;
    dropped_now = ingress_admission_fire_s1 && admission_ingress_drop_s1;
    charge_now = admission_ingress_charge_s1;
    copies_now = admission_ingress_copies_s1;

    // the queue manager checks a pushout against the queue as it is now, and removes only a head
    // that it shows
    pushout_now = admission_queue_pushout_valid && queue_admission_pushout_ready;
    pushout_done_now = 0;
    if (pushout_now) begin
      int queue = int'(admission_queue_pushout_queue);
      pushout_done_now = queue_list[queue].size() > 0 && !head_stall[queue] &&
          queue != dequeue_queue &&
          queue % NUM_CLASSES != PROTECTED &&
          queue_cells[queue] - queue_list[queue][0].cells >= reserve[queue];
    end

    // staleness window seen from outside
    begin
      bit changed = 0;
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (model.key[queue] != previous_keys[queue]) changed = 1;
        previous_keys[queue] = model.key[queue];
      end
      stable_cycles = changed ? 0 : stable_cycles + 1;
      if (stable_cycles >= NUM_QUEUES) stable_checks++;
    end
  endtask

  // APPLY THE EDGE
  function automatic void update();
    int port = slot_port;
    model.advance();

    if (written_now) begin
      free_cells--;
      port_sent[port]++;
      if (ingress_admission_cell_s1.last) begin
        completed_t done;
        frame_table[port_id[port]] = '{
            cells: port_cells[port],
            planned: ones(copies_now),
            released: 0,
            charge_target: int'(charge_now.target),
            charge_cells: int'(charge_now.cells)
        };
        done = '{
            id: port_id[port],
            cells: port_cells[port],
            class_index: port_class[port],
            copies: copies_now
        };
        replicator_fifo[(port_class[port]==PROTECTED)?1 : 0].push_back(done);
        new_frame(port);
      end
      slot_busy = 0;
    end else if (dropped_now) begin
      free_cells += port_sent[port];
      new_frame(port);
      slot_busy = 0;
    end

    if (advance_now) begin
      slot_busy = look_busy;
      slot_port = look_port;
      look_busy = 0;
    end

    if (free_now) begin
      free_cells += frame_table[free_id_now].cells;
      frame_table.delete(free_id_now);
    end
    if (counted_now) void'(release_pipe.pop_front());

    if (write_queue >= 0) reserve[write_queue] = write_value;

    // removals before the append, so a queue emptied in this cycle takes the new copy
    for (int queue = 0; queue < NUM_QUEUES; queue++) head_stall[queue] = 0;
    dequeue_response_queue = dequeue_queue;
    if (dequeue_queue >= 0) begin
      copy_t gone = queue_list[dequeue_queue].pop_front();
      queue_cells[dequeue_queue] -= gone.cells;
      entries_in_queues--;
      head_stall[dequeue_queue] = chance(head_stall_percent);
      release_copy(gone.id, 1'b0);
    end
    response_next = pushout_now;
    response_next_done = pushout_done_now;
    response_next_queue = int'(admission_queue_pushout_queue);
    if (pushout_done_now) begin
      int queue = int'(admission_queue_pushout_queue);
      response_next_copy = queue_list[queue].pop_front();
      queue_cells[queue] -= response_next_copy.cells;
      entries_in_queues--;
      head_stall[queue] = chance(head_stall_percent);
      release_copy(response_next_copy.id, 1'b1);
    end
    if (append_now) begin
      queue_list[append_queue_now].push_back(append_copy);
      queue_cells[append_queue_now] += append_copy.cells;
      entries_in_queues++;
    end
    if (release_now) void'(replicator_fifo[append_fifo].pop_front());
  endfunction

  // COVERAGE GOALS OF EACH TEST
  task automatic finish();
    string kind = test_name.substr(0, test_name.len() - BUILD.len() - 2);
    string missing = "";
    $display("%s: refused limit %0d entries %0d fifo %0d, tail %0d, shared %0d, charged %0d,",
             test_name, model.count_refused_limit, model.count_refused_entries,
             model.count_refused_fifo, model.count_tail_refused, model.count_first_refused_shared,
             model.count_charged_cells);
    $display("  exhausted %0d, cut %0d, issued %0d, done %0d, cancelled %0d, retired %0d,",
             model.count_reserve_exhausted, model.count_cut, model.count_issued, model.count_done,
             model.count_cancelled, model.count_retired);
    $display("  max by append %0d removal %0d runner %0d scan %0d, runner changes %0d,",
             model.count_max_by_append, model.count_max_by_removal, model.count_max_by_runner,
             model.count_max_by_scan, model.count_runner_changes);
    $display("  rewrites %0d, stable checks %0d, owed reserve taken %0d kept %0d",
             same_cycle_rewrites, stable_checks, model.count_owed_taken, model.count_owed_kept);
    $display("  raises in flight %0d, cells from a raise %0d, shortfalls %0d, refused by one %0d,",
             model.count_raise_writes, model.count_raise_used, model.count_shortfall_writes,
             model.count_shortfall_refused);
    $display("  exempt cells past a cut reserve %0d, shortfalls replaced %0d",
             model.count_kept_used, model.count_shortfall_replaced);
    $display("  after an accepted copy: limit %0d entries %0d, RESERVE in the slot %0d, resets %0d",
             limit_after_accept, entries_after_accept, reserve_in_slot, mid_frame_resets);
    $display("  last copies pushed out %0d, promises taken over %0d", last_copies_pushed,
             model.count_takeovers);
    case (kind)
      "refusal": begin
        if (model.count_refused_limit == 0) missing = "limit refusal";
        if (model.count_refused_entries == 0) missing = "entry refusal";
        if (model.count_refused_fifo == 0) missing = "fifo refusal";
      end
      "reserve": begin
        if (model.count_charged_cells == 0) missing = "charged cell";
        if (model.count_reserve_exhausted == 0) missing = "reserve used up in a frame";
      end
      "write_rule": begin
        if (model.count_first_refused_shared == 0) missing = "first cell refused";
        if (model.count_cut == 0) missing = "frame cut";
      end
      "tail_drop", "tail_drop_reserve", "tail_drop_full": begin
        if (model.count_tail_refused == 0) missing = "tail-drop refusal";
        if (kind == "tail_drop_full" && model.count_owed_kept == 0) begin
          missing = "reserve owed to an exempt frame kept from another frame";
        end
        if (model.count_owed_taken != 0) fail("reserve owed to an exempt frame was taken");
        if (model.count_cut != 0) fail("an admitted frame was cut in tail-drop mode");
      end
      "pushout": begin
        if (model.count_issued == 0) missing = "pushout";
        if (model.count_done == 0) missing = "done response";
        if (model.count_cancelled == 0) missing = "cancelled response";
        if (model.count_retired == 0) missing = "retired promise";
      end
      "max": begin
        if (stable_checks == 0) missing = "stable window";
        if (!EXACT_VICTIM) begin
          if (model.count_max_by_append == 0) missing = "append compare";
          if (model.count_max_by_runner == 0) missing = "runner-up compare";
          if (model.count_max_by_scan == 0) missing = "scan compare";
          if (model.count_runner_changes == 0) missing = "runner-up change";
        end
      end
      "reserve_rewrite": begin
        if (same_cycle_rewrites == 0) missing = "same-cycle reserve write";
      end
      "reserve_raise": begin
        if (model.count_raise_writes == 0) missing = "raise with frames in flight";
        if (model.count_raise_used == 0) missing = "cell written from a raise";
        if (model.count_tail_refused == 0) missing = "tail-drop refusal";
        if (model.count_cut != 0) fail("an admitted frame was cut in tail-drop mode");
      end
      "reserve_cut", "reserve_cut_repeat": begin
        if (model.count_shortfall_writes == 0) missing = "reserve cut below an owed rest";
        if (kind == "reserve_cut_repeat" && model.count_shortfall_replaced == 0) begin
          missing = "queue written again while its shortfall is kept";
        end
        if (model.count_shortfall_refused == 0) missing = "first cell refused for a shortfall";
        if (model.count_kept_used == 0) missing = "exempt frame continued past a cut reserve";
        if (model.count_cut != 0) fail("an admitted frame was cut in tail-drop mode");
      end
      "slot_limit": begin
        if (limit_after_accept < 20) missing = "limit refusal right after an accepted copy";
      end
      "slot_entries": begin
        if (entries_after_accept < 10) missing = "entry refusal right after accepted copies";
      end
      "slot_reserve": begin
        if (reserve_in_slot < 20) missing = "RESERVE write on the queue the slot charges";
      end
      "slot_reset": begin
        if (mid_frame_resets < 4) missing = "reset with cells in both slot stages";
      end
      "last_copy": begin
        if (last_copies_pushed < 20) missing = "last copy of a multicast frame pushed out";
        if (!EXACT_VICTIM && model.count_takeovers < 5) begin
          missing = "promise taken over by a later copy";
        end
      end
      default: begin
        missing = finish_shortfall_test(kind);
        if (missing == "") missing = finish_hold_test(kind);
        if (missing == "") missing = finish_cut_free_test(kind);
        if (missing == "") missing = finish_script_test(kind);
      end
    endcase
    if (missing != "") fail({"not reached: ", missing});
    $display("RESULT %s PASS", test_name);
    $finish;
  endtask

  // SHORTFALL AND RAISE TESTS
  int keep_write_percent = 0;
  int raise_queue = -1;
  int raise_value = 0;
  int raise_period = 1;
  int raise_writes_left = 0;

  function automatic bit configure_shortfall_test();
    keep_write_percent = 0;
    raise_queue = -1;
    case (test_name.substr(0, test_name.len() - BUILD.len() - 2))
      "reserve_cut_stale": begin
        pushout_enable_start = 0;
        reserve_write_percent = 3;
        reserve_cut_only = 1;
        keep_write_percent = 10;
        reserve_start = 64;
        reserve_max = 64;
        load_percent = 80;
        protected_percent = 60;
        multicast_percent = 0;
        error_percent = 0;
        frame_cells_min = frame_cells_max;
        drain_percent = 2;
        preload_cells = NUM_CELLS - NUM_PORTS * reserve_start - NUM_CELLS / 32;
      end
      "reserve_raise_repeat": begin
        pushout_enable_start = 1;
        reserve_write_percent = 0;
        raise_queue = 0;
        raise_value = 20;
        raise_period = 500;
        load_percent = 80;
        drain_percent = 3;
        error_percent = 0;
        frame_cells_min = 16;
        preload_cells = NUM_CELLS - NUM_CELLS / 16;
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  // Idle queues rewritten with their own value keep the guard set without any change of held.
  // The raise test enables pushout for half of each period, so frames admitted then are in
  // flight when one queue is written 20, 0, 20, 0 and so on with pushout disabled.
  function automatic void drive_shortfall_test();
    int phase;
    if (quiet || write_queue >= 0) return;
    if (keep_write_percent > 0 && chance(keep_write_percent)) begin
      write_queue = $urandom_range(NUM_QUEUES - 1, 0);
      if (write_queue % NUM_CLASSES == PROTECTED) write_queue--;
      write_value = reserve[write_queue];
    end
    if (raise_queue >= 0) begin
      phase = cycle % raise_period;
      if (phase == 0) pushout_enable = 1;
      if (phase == raise_period / 2) begin
        pushout_enable = 0;
        raise_writes_left = 24;
      end
      if (phase > raise_period / 2 && phase % 5 == 0 && raise_writes_left > 0) begin
        write_queue = raise_queue;
        write_value = (reserve[raise_queue] == 0) ? raise_value : 0;
        raise_writes_left--;
      end
    end
  endfunction

  function automatic string finish_shortfall_test(string kind);
    $display("  shortfalls lowered %0d, first cells a stale shortfall refuses %0d,",
             model.count_shortfall_lowered, model.count_stale_admitted);
    $display("  raises lowered %0d, cuts a summed raise writes %0d, tail-drop frames cut %0d",
             model.count_raise_lowered, model.count_summed_raise_cut, model.count_cut_tail);
    case (kind)
      "reserve_cut_stale": begin
        if (model.count_cut != 0) fail("an admitted frame was cut in tail-drop mode");
        if (model.count_shortfall_writes == 0) return "reserve cut below an owed rest";
        if (model.count_shortfall_lowered == 0) return "shortfall lowered between writes";
        if (model.count_stale_admitted == 0) return "first cell that a stale shortfall refuses";
      end
      "reserve_raise_repeat": begin
        if (model.count_cut_tail != 0) fail("a frame admitted in tail-drop mode was cut");
        if (model.count_raise_lowered == 0) return "raise lowered by a later write";
        if (model.count_summed_raise_cut == 0) return "cell that a summed raise writes";
      end
      default: ;
    endcase
    return "";
  endfunction

  // HELD FRAME TESTS
  // One port sends maximum frames and holds each after a few cells while the write slot stays
  // idle, then a RESERVE write lands in one of those idle cycles. Every round starts from an empty
  // buffer, and the frame is cleared from its queue before the next.
  //
  // In reserve_raise_held an idle queue holds all but HOLD_SHARED cells of the empty buffer, and
  // an empty queue is raised during the hold or in the idle cycle right after the last cell. The
  // raise is written back to zero once the frame has gone.
  //
  // In reserve_cut_held an idle reserve of 4,000 keeps held above free, so shared free is zero
  // throughout. The frame goes to queue (2, 0), whose reserve of 64 is lowered to 0 or 10 during
  // the hold, and the rest of the frame must come from free.
  localparam int HOLD_PORT = 1;
  localparam int HOLD_CYCLES = 120;
  localparam int HOLD_SHARED = 64;  // shared free at the start of every raise round
  localparam int RAISE_KINDS = 6;
  localparam int RAISE_QUEUE = 2;
  localparam int CUT_KINDS = 4;
  localparam int CUT_RESERVE = 64;
  localparam int CUT_IDLE_RESERVE = 4000;

  typedef enum int {
    HOLD_NONE,
    HOLD_RAISE,
    HOLD_CUT
  } hold_mode_t;

  typedef enum int {
    HOLD_SETTLE,
    HOLD_HEAD,
    HOLD_WAIT,
    HOLD_REST,
    HOLD_CLEAN
  } hold_phase_t;

  // Cells written before the hold in each kind of round. A maximum frame means the raise follows
  // the last cell.
  int raise_head_cells[RAISE_KINDS] = '{1, 1, 1, 2, 31, MAX_FRAME_CELLS};
  int raise_values[RAISE_KINDS] = '{40, 200, 33, 40, 40, 40};
  int cut_head_cells[CUT_KINDS] = '{3, 1, 12, 31};

  // Settings
  hold_mode_t hold_mode = HOLD_NONE;
  int hold_destination;
  int hold_idle_queue;
  int hold_kinds;
  int hold_step;  // spreads the write over the hold from round to round
  int cut_value;

  // Round state
  hold_phase_t hold_phase;
  int hold_round;
  int hold_since;
  int hold_write_at;
  int hold_frame_id;

  // Results
  int raise_first_writes;  // raises while only the first cell is written
  int raise_end_writes;  // raises right after the last cell
  int cut_frames_whole;
  int cut_frames_cut;

  function automatic int hold_target_queue();
    return hold_destination * NUM_CLASSES;
  endfunction

  function automatic int hold_head_cells();
    int kind = hold_round % hold_kinds;
    return (hold_mode == HOLD_RAISE) ? raise_head_cells[kind] : cut_head_cells[kind];
  endfunction

  function automatic bit configure_hold_test();
    hold_mode = HOLD_NONE;
    case (test_name.substr(0, test_name.len() - BUILD.len() - 2))
      "reserve_raise_held": hold_mode = HOLD_RAISE;
      "reserve_cut_held_0": begin
        hold_mode = HOLD_CUT;
        cut_value = 0;
      end
      "reserve_cut_held_10": begin
        hold_mode = HOLD_CUT;
        cut_value = 10;
      end
      default: return 0;
    endcase

    if (hold_mode == HOLD_RAISE) begin
      hold_destination = NUM_PORTS - 1;
      hold_idle_queue = (NUM_PORTS - 2) * NUM_CLASSES + 1;
      hold_kinds = RAISE_KINDS;
      hold_step = 7;
      test_cycles = 6000;
      reserve_max = 0;
      protected_reserve = 0;
    end else begin
      hold_destination = 2;
      hold_idle_queue = (NUM_PORTS - 1) * NUM_CLASSES + 1;
      hold_kinds = CUT_KINDS;
      hold_step = 37;
      test_cycles = 4000;
    end

    directed_maximum_frames();
    return 1;
  endfunction

  // Tail drop with maximum frames only, every port sending and nothing random
  function automatic void directed_maximum_frames();
    pushout_enable_start = 0;
    reserve_write_percent = 0;
    load_percent = 100;
    drain_percent = 0;
    error_percent = 0;
    multicast_percent = 0;
    protected_percent = 0;
    frame_cells_min = MAX_FRAME_CELLS;
    frame_cells_max = MAX_FRAME_CELLS;
  endfunction

  function automatic void shape_hold_frame(int port);
    if (hold_mode == HOLD_NONE) return;
    port_class[port] = 0;
    port_destinations[port] = 16'(1) << hold_destination;
    port_error_at[port] = -1;
  endfunction

  function automatic void reset_hold_test();
    if (hold_mode == HOLD_NONE) return;
    hold_phase = HOLD_SETTLE;
    hold_round = 0;
    hold_frame_id = -1;
    raise_first_writes = 0;
    raise_end_writes = 0;
    cut_frames_whole = 0;
    cut_frames_cut = 0;
  endfunction

  function automatic bit hold_port_offers(int port);
    if (hold_mode == HOLD_NONE) return 1;
    if (port != HOLD_PORT || port_id[port] != hold_frame_id) return 0;
    if (hold_phase == HOLD_HEAD) return port_sent[port] < hold_head_cells();
    return hold_phase == HOLD_REST;
  endfunction

  function automatic void write_reserve(int queue, int value);
    write_queue = queue;
    write_value = value;
  endfunction

  // 1 while the starting reserves of a round are still being written
  function automatic bit write_settle_reserves();
    if (hold_mode == HOLD_RAISE) begin
      int held_sum = 0;
      foreach (reserve[queue]) held_sum += reserve[queue];
      if (held_sum == NUM_CELLS - HOLD_SHARED) return 0;
      write_reserve(hold_idle_queue,
                    reserve[hold_idle_queue] + NUM_CELLS - HOLD_SHARED - held_sum);
    end else if (reserve[hold_idle_queue] != CUT_IDLE_RESERVE) begin
      write_reserve(hold_idle_queue, CUT_IDLE_RESERVE);
    end else if (reserve[hold_target_queue()] != CUT_RESERVE) begin
      write_reserve(hold_target_queue(), CUT_RESERVE);
    end else begin
      return 0;
    end
    return 1;
  endfunction

  function automatic bit hold_round_cleared(int target);
    if (free_cells != NUM_CELLS || release_pipe.size() != 0 || queue_list[target].size() != 0) begin
      return 0;
    end
    if (hold_mode == HOLD_RAISE) return cycle > hold_since + 2 && reserve[RAISE_QUEUE] == 0;
    return replicator_fifo[0].size() == 0;
  endfunction

  function automatic void drive_hold_test();
    int kind;
    int target;
    bit slot_idle;
    bit frame_ended;
    if (hold_mode == HOLD_NONE || quiet || write_queue >= 0) return;
    kind = hold_round % hold_kinds;
    target = hold_target_queue();
    slot_idle = !slot_busy && !look_busy;
    frame_ended = port_id[HOLD_PORT] != hold_frame_id;

    case (hold_phase)
      HOLD_SETTLE: begin
        if (!write_settle_reserves() && slot_idle && free_cells == NUM_CELLS &&
            release_pipe.size() == 0 && replicator_fifo[0].size() == 0 &&
            queue_list[target].size() == 0) begin
          hold_frame_id = port_id[HOLD_PORT];
          hold_phase = HOLD_HEAD;
        end
      end

      HOLD_HEAD: begin
        if (hold_mode == HOLD_RAISE && frame_ended && slot_idle) begin
          write_reserve(RAISE_QUEUE, raise_values[kind]);
          raise_end_writes++;
          hold_since = cycle;
          hold_phase = HOLD_CLEAN;
        end else if (slot_idle && port_sent[HOLD_PORT] == hold_head_cells()) begin
          hold_since = cycle;
          hold_write_at = cycle + 1 + (hold_round * hold_step) % (HOLD_CYCLES - 20);
          hold_phase = HOLD_WAIT;
        end
      end

      HOLD_WAIT: begin
        if (cycle == hold_write_at) begin
          if (hold_mode == HOLD_RAISE) begin
            write_reserve(RAISE_QUEUE, raise_values[kind]);
            raise_first_writes += (raise_head_cells[kind] == 1);
          end else begin
            write_reserve(target, cut_value);
          end
        end
        if (cycle >= hold_since + HOLD_CYCLES) hold_phase = HOLD_REST;
      end

      HOLD_REST: begin
        if (frame_ended) begin
          if (hold_mode == HOLD_CUT) begin
            bit whole = frame_table.exists(hold_frame_id) &&
                frame_table[hold_frame_id].cells == MAX_FRAME_CELLS;
            cut_frames_whole += whole;
            cut_frames_cut += !whole;
          end
          hold_since = cycle;
          hold_phase = HOLD_CLEAN;
        end
      end

      // pause of the destination released
      HOLD_CLEAN: begin
        if (hold_mode == HOLD_RAISE && cycle == hold_since + 2) write_reserve(RAISE_QUEUE, 0);
        if (queue_list[target].size() > 0 && !head_stall[target]) dequeue_queue = target;
        if (hold_round_cleared(target)) begin
          hold_round++;
          hold_phase = HOLD_SETTLE;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic string finish_hold_test(string kind);
    case (kind)
      "reserve_raise_held": begin
        $display("  held rounds %0d, raises after a first cell %0d, raises after a last cell %0d",
                 hold_round, raise_first_writes, raise_end_writes);
        if (model.count_cut != 0) fail("an admitted frame was cut in tail-drop mode");
        if (hold_round < 2 * RAISE_KINDS) return "every kind of round twice";
        if (raise_first_writes == 0) return "raise while only the first cell is written";
        if (raise_end_writes == 0) return "raise right after the last cell";
        if (model.count_raise_used == 0) return "cell written from a raise";
      end
      "reserve_cut_held_0", "reserve_cut_held_10": begin
        $display("  cut rounds %0d, frames whole %0d, frames cut %0d, exempt cells from free %0d",
                 hold_round, cut_frames_whole, cut_frames_cut, model.count_exempt_free);
        if (model.count_cut != 0 || cut_frames_cut != 0) begin
          fail("an admitted frame was cut in tail-drop mode");
        end
        if (cut_frames_whole < 2 * CUT_KINDS) return "every kind of round twice";
        if (model.count_exempt_free == 0) return "exempt cell written from free below held";
      end
      default: ;
    endcase
    return "";
  endfunction

  // SHORTFALL LOWERED BY A FREE RECORD
  // Every drain takes a queue that has a shortfall where one holds frames, so free records lower
  // shortfalls in cycles where exempt frames of other queues write cells and add to their own owed
  // rest. The drain rate stays that of the cut test, which keeps the buffer near full. The run is
  // long because a first cell seldom meets a freshly lowered shortfall at the refusal threshold.
  bit drain_short_queues = 0;
  int short_queue_frees = 0;

  function automatic void drive_cut_free_test();
    int start;
    if (free_now && frame_table[free_id_now].charge_cells > 0 &&
        model.shortfall[frame_table[free_id_now].charge_target] > 0) begin
      short_queue_frees++;
    end
    if (!drain_short_queues || dequeue_queue < 0) return;
    start = $urandom_range(NUM_QUEUES - 1, 0);
    for (int offset = 0; offset < NUM_QUEUES; offset++) begin
      int queue = (start + offset) % NUM_QUEUES;
      if (model.shortfall[queue] > 0 && queue_list[queue].size() > 0 && !head_stall[queue]) begin
        dequeue_queue = queue;
        break;
      end
    end
  endfunction

  function automatic string finish_cut_free_test(string kind);
    if (kind != "reserve_cut_free") return "";
    $display("  charged frees of a queue with a shortfall %0d", short_queue_frees);
    if (model.count_cut != 0) fail("an admitted frame was cut in tail-drop mode");
    if (model.count_shortfall_writes == 0) return "reserve cut below an owed rest";
    if (short_queue_frees == 0) return "charged free of a queue with a shortfall";
    if (model.count_shortfall_lowered == 0) return "shortfall lowered between writes";
    return "";
  endfunction

  // SCRIPTED CASES
  // Maximum class-0 frames in tail-drop mode, sent, held and resumed in a fixed order with RESERVE
  // writes and mode changes between them. The buffer starts at an exact free count, filled with
  // protected-class frames so that no key is above zero, and nothing drains. Each step waits for
  // the slot to empty and is followed by a few idle cycles. The fill is placed once the protected
  // reserves are written, because held entries are counted from an empty buffer at reset.
  localparam int SCRIPT_GAP = 3;

  typedef enum int {
    SCRIPT_SEND,
    SCRIPT_WRITE,
    SCRIPT_WRITE_AT,
    SCRIPT_MODE
  } script_kind_t;

  typedef struct {
    script_kind_t kind;
    int port;
    int queue;
    int amount;  // cells sent of the frame, RESERVE value or pushout enable
    int at_cell;  // write in the decision cycle of this cell of the port's frame
  } script_step_t;

  typedef enum int {
    EXPECT_ANY,
    EXPECT_WHOLE,
    EXPECT_REFUSED
  } script_expect_t;

  typedef enum int {
    FRAME_OPEN,
    FRAME_WHOLE,
    FRAME_REFUSED,
    FRAME_CUT
  } script_outcome_t;

  bit script_test = 0;
  script_step_t script_steps[$];
  int script_destination[NUM_PORTS];  // -1: port not in the case
  script_expect_t script_expect[NUM_PORTS];
  int script_free;
  int script_configure_queue[$];
  int script_configure_value[$];
  bit script_armed;
  int script_step;
  int script_resume;
  int script_frame_id[NUM_PORTS];
  int script_allowed[NUM_PORTS];
  int script_sent[NUM_PORTS];
  script_outcome_t script_outcome[NUM_PORTS];
  int script_slot_port;  // port whose cell was decided in the cycle of the last timed write
  int script_slot_cell;
  int script_slot_writes;

  function automatic void script_send(int port, int cells);
    script_steps.push_back('{kind: SCRIPT_SEND, port: port, queue: 0, amount: cells, at_cell: 0});
  endfunction

  function automatic void script_write(int queue, int value);
    script_steps.push_back('{kind: SCRIPT_WRITE, port: 0, queue: queue, amount: value, at_cell: 0});
  endfunction

  function automatic void script_write_at(int port, int decided, int queue, int value);
    script_steps.push_back('{
        kind: SCRIPT_WRITE_AT,
        port: port,
        queue: queue,
        amount: value,
        at_cell: decided
    });
  endfunction

  function automatic void script_mode(bit enable);
    script_steps.push_back('{kind: SCRIPT_MODE, port: 0, queue: 0, amount: int'(enable), at_cell: 0});
  endfunction

  function automatic void script_frame(int port, int destination, script_expect_t expected);
    script_destination[port] = destination;
    script_expect[port] = expected;
  endfunction

  function automatic void script_configure(int queue, int value);
    script_configure_queue.push_back(queue);
    script_configure_value.push_back(value);
  endfunction

  // Queue (2, 0) takes the frames under test, and an idle queue on the last port holds most of
  // the buffer where a case needs held just below free.
  function automatic bit configure_script_test();
    int target = 2 * NUM_CLASSES;
    int idle = (NUM_PORTS - 1) * NUM_CLASSES + 1;
    string kind = test_name.substr(0, test_name.len() - BUILD.len() - 2);
    script_steps.delete();
    script_configure_queue.delete();
    script_configure_value.delete();
    foreach (script_destination[port]) script_destination[port] = -1;
    foreach (script_expect[port]) script_expect[port] = EXPECT_ANY;
    script_free = NUM_CELLS;
    case (kind)
      // A frame within reserve that is not exempt charges only the room left beside an exempt
      // frame, so a later frame outside reserve is refused rather than a cut of the exempt frame.
      "reserve_owed_kept": begin
        protected_reserve = 0;
        script_free = 120;
        script_configure(target, 40);
        script_configure(6 * NUM_CLASSES, 40);
        script_frame(0, 6, EXPECT_WHOLE);
        script_frame(1, 2, EXPECT_WHOLE);
        script_frame(3, 2, EXPECT_WHOLE);
        script_frame(4, 5, EXPECT_REFUSED);
        script_send(0, 1);
        script_send(1, 3);
        script_send(3, MAX_FRAME_CELLS);
        script_send(4, MAX_FRAME_CELLS);
        script_send(1, MAX_FRAME_CELLS);
        script_send(0, MAX_FRAME_CELLS);
      end
      // A raise, an exempt frame admitted on the raised room, and the raise written back while a
      // frame outside reserve still needs it
      "reserve_raise_lowered", "reserve_raise_lowered_32", "reserve_raise_lowered_twice": begin
        script_configure(idle, NUM_CELLS - 32 - NUM_PORTS * protected_reserve);
        script_frame(3, 4, EXPECT_WHOLE);
        script_frame(1, 2, EXPECT_WHOLE);
        script_send(3, 22);
        script_write(target, (kind == "reserve_raise_lowered_32") ? 32 : 40);
        script_send(1, 3);
        if (kind == "reserve_raise_lowered_twice") begin
          script_write(target, 20);
          script_send(1, 8);
        end
        script_write(target, 0);
        script_send(1, MAX_FRAME_CELLS);
        script_send(3, MAX_FRAME_CELLS);
      end
      // The lowering lands in the cycle that charges the exempt frame's third or first cell, so
      // the raise must take used with that cell.
      "reserve_lowered_in_slot", "reserve_lowered_at_first": begin
        script_configure(idle, NUM_CELLS - 32 - NUM_PORTS * protected_reserve);
        script_frame(3, 4, EXPECT_WHOLE);
        script_frame(1, 2, EXPECT_WHOLE);
        script_send(3, 22);
        script_write(target, 40);
        buffer_ready_percent = 100;
        if (kind == "reserve_lowered_in_slot") begin
          script_send(1, 2);
          script_write_at(1, 3, target, 0);
        end else begin
          script_write_at(1, 1, target, 0);
        end
        script_send(1, MAX_FRAME_CELLS);
        script_send(3, MAX_FRAME_CELLS);
      end
      // A lowering in pushout mode takes the exempt frame's rest out of the shortfall, so while
      // that frame is in flight a first cell in tail-drop mode must cover every exempt rest.
      "reserve_pushout_write", "reserve_loose_order": begin
        protected_reserve = 0;
        script_free = 83;
        script_configure(target, 40);
        script_configure(6 * NUM_CLASSES, 40);
        script_frame(1, 2, EXPECT_ANY);
        script_frame(0, 6, EXPECT_WHOLE);
        script_frame(4, 5, EXPECT_REFUSED);
        script_send(1, 3);
        script_mode(1);
        script_write(target, 0);
        script_mode(0);
        script_send(0, 1);
        if (kind == "reserve_loose_order") begin
          script_send(4, 1);
          script_send(1, MAX_FRAME_CELLS);
          script_send(4, MAX_FRAME_CELLS);
        end else begin
          script_send(4, MAX_FRAME_CELLS);
          script_send(1, MAX_FRAME_CELLS);
        end
        script_send(0, MAX_FRAME_CELLS);
      end
      // The same without a write. A frame within reserve charges the room owed to the exempt
      // frame while pushout is enabled.
      "reserve_loose_charge": begin
        protected_reserve = 0;
        script_free = 120;
        script_configure(target, 40);
        script_configure(6 * NUM_CLASSES, 40);
        script_frame(1, 2, EXPECT_ANY);
        script_frame(3, 2, EXPECT_WHOLE);
        script_frame(4, 5, EXPECT_REFUSED);
        script_send(1, 3);
        script_mode(1);
        script_send(3, MAX_FRAME_CELLS);
        script_mode(0);
        script_send(4, 1);
        script_send(1, MAX_FRAME_CELLS);
        script_send(4, MAX_FRAME_CELLS);
      end
      default: return 0;
    endcase
    script_test = 1;
    test_cycles = 1500;
    directed_maximum_frames();
    return 1;
  endfunction

  function automatic void shape_script_frame(int port);
    if (!script_test) return;
    port_class[port] = 0;
    port_destinations[port] = 16'(1) << ((script_destination[port] < 0) ? 0 :
                                         script_destination[port]);
    port_error_at[port] = -1;
  endfunction

  function automatic void reset_script_test();
    if (!script_test) return;
    foreach (script_configure_queue[index]) begin
      configure_queue.push_back(script_configure_queue[index]);
      configure_value.push_back(script_configure_value[index]);
    end
    script_armed = 0;
    script_step = 0;
    script_resume = 0;
    script_slot_port = -1;
    script_slot_cell = 0;
    script_slot_writes = 0;
    foreach (script_allowed[port]) begin
      script_allowed[port] = 0;
      script_sent[port] = 0;
      script_outcome[port] = FRAME_OPEN;
    end
  endfunction

  function automatic void fill_script_buffer();
    int fill_port = 0;
    while (free_cells > script_free) begin
      int cells = (free_cells - script_free < MAX_FRAME_CELLS) ? free_cells - script_free :
          MAX_FRAME_CELLS;
      queue_stored_frame(fill_port * NUM_CLASSES + PROTECTED, cells);
      fill_port = (fill_port + 1) % NUM_PORTS;
    end
  endfunction

  function automatic bit script_port_offers(int port);
    if (!script_test) return 1;
    return script_armed && port_id[port] == script_frame_id[port] &&
        port_sent[port] < script_allowed[port];
  endfunction

  function automatic void drive_script_test();
    bit slot_idle = !slot_busy && !look_busy;
    script_step_t step;
    if (!script_test || !rst_n || quiet || write_queue >= 0) return;
    if (!script_armed) begin
      fill_script_buffer();
      foreach (script_frame_id[port]) script_frame_id[port] = port_id[port];
      script_armed  = 1;
      script_resume = cycle + SCRIPT_GAP;
    end

    // outcome of each frame in the case
    foreach (script_outcome[port]) begin
      if (script_destination[port] >= 0 && script_outcome[port] == FRAME_OPEN) begin
        if (port_id[port] != script_frame_id[port]) begin
          int id = script_frame_id[port];
          script_outcome[port] = (frame_table.exists(id) && frame_table[id].cells == MAX_FRAME_CELLS)
              ? FRAME_WHOLE : (script_sent[port] == 0) ? FRAME_REFUSED : FRAME_CUT;
        end else begin
          script_sent[port] = port_sent[port];
        end
      end
    end

    // the cell in the slot at a timed write must have been decided in that cycle
    if (script_slot_port >= 0) begin
      if (port_sent[script_slot_port] == script_slot_cell) script_slot_writes++;
      script_slot_port = -1;
    end

    if (cycle < script_resume || script_step >= script_steps.size()) return;
    step = script_steps[script_step];
    case (step.kind)
      SCRIPT_SEND: begin
        script_allowed[step.port] = step.amount;
        if (!slot_idle || (port_id[step.port] == script_frame_id[step.port] &&
                           port_sent[step.port] < step.amount)) begin
          return;
        end
      end
      SCRIPT_WRITE: begin
        write_queue = step.queue;
        write_value = step.amount;
      end
      SCRIPT_WRITE_AT: begin
        script_allowed[step.port] = step.at_cell;
        if (!(slot_busy && slot_port == step.port && port_id[step.port] == script_frame_id[step.port]
              && port_sent[step.port] == step.at_cell - 1)) begin
          return;
        end
        write_queue = step.queue;
        write_value = step.amount;
        script_slot_port = step.port;
        script_slot_cell = step.at_cell;
      end
      SCRIPT_MODE: pushout_enable = step.amount != 0;
      default: ;
    endcase
    script_step++;
    script_resume = cycle + SCRIPT_GAP;
  endfunction

  function automatic string finish_script_test(string kind);
    string outcomes = "";
    if (!script_test) return "";
    foreach (script_outcome[port]) begin
      if (script_destination[port] >= 0) begin
        outcomes = {outcomes, $sformatf(" port %0d %s", port, script_outcome[port].name())};
      end
    end
    $display("  steps %0d of %0d, frames:%s", script_step, script_steps.size(), outcomes);
    $display("  cells from a raise %0d, exempt cells from free %0d", model.count_raise_used,
             model.count_exempt_free);
    foreach (script_outcome[port]) begin
      if (script_expect[port] == EXPECT_WHOLE && script_outcome[port] == FRAME_CUT) begin
        fail("an admitted frame was cut in tail-drop mode");
      end
    end
    if (script_step < script_steps.size()) return "every step of the case";
    foreach (script_outcome[port]) begin
      if ((script_expect[port] == EXPECT_WHOLE && script_outcome[port] != FRAME_WHOLE) ||
          (script_expect[port] == EXPECT_REFUSED && script_outcome[port] != FRAME_REFUSED)) begin
        fail($sformatf("port %0d frame %s, expected %s", port, script_outcome[port].name(),
                       script_expect[port].name()));
      end
    end
    foreach (script_steps[index]) begin
      if (script_steps[index].kind == SCRIPT_WRITE_AT && script_slot_writes == 0) begin
        return "RESERVE write in the decision cycle of the chosen cell";
      end
    end
    if (kind == "reserve_owed_kept" && model.count_owed_kept == 0) begin
      return "reserve owed to an exempt frame kept from another frame";
    end
    if ((kind.substr(0, 20) == "reserve_raise_lowered" || kind.substr(0, 14) == "reserve_lowered")
        && model.count_raise_used == 0) begin
      return "cell written from a raise";
    end
    if ((kind.substr(0, 12) == "reserve_loose" || kind == "reserve_pushout_write") &&
        model.count_loose_refused == 0) begin
      return "first cell refused for an exempt rest after a pushout period";
    end
    return "";
  endfunction

  // MAIN LOOP
  initial begin
    string build;
    if (!$value$plusargs("build=%s", build) || build != BUILD) begin
      // another build is under test
    end else begin
      if (!$value$plusargs("test=%s", test_name)) test_name = "random";
      test_name = {test_name, "_", BUILD};
      model = new();
      configure();
      void'($value$plusargs("cycles=%d", test_cycles));
      reset_surroundings();
      drive();
      repeat (3) begin
        #CLOCK_HALF clk = 1'b1;
        #CLOCK_HALF clk = 1'b0;
      end
      rst_n = 1'b1;
      for (cycle = 0; cycle < test_cycles; cycle++) begin
        quiet = (quiet_every > 0 && (cycle % quiet_every) >= quiet_every - quiet_length) ||
            configure_queue.size() > 0;
        drive();
        #CLOCK_HALF;
        check();
        #(CLOCK_HALF - 1) clk = 1'b1;
        update();
        if (cycle == reset_at || (reset_every > 0 && cycle >= next_reset && look_busy &&
                                  slot_busy && port_sent[slot_port] > 0)) begin
          if (reset_every > 0) begin
            mid_frame_resets++;
            next_reset = cycle + reset_every;
          end
          #1 rst_n = 1'b0;
          reset_surroundings();
          #1 rst_n = 1'b1;
        end
        #CLOCK_HALF clk = 1'b0;
      end
      if (mismatches != 0) fail("model mismatch");
      finish();
    end
  end

  // WATCHDOG
  initial begin
    string build;
    if ($value$plusargs("build=%s", build) && build == BUILD) begin
      #(2 * CLOCK_HALF * 400000);
      $display("RESULT %s FAIL watchdog", test_name);
      $fatal(1, "watchdog");
    end
  end

endmodule
