// Two builds of the admission engine on one set of inputs, compared output by output every cycle.
module mlw_admission_equiv
  import ref_mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned NUM_CLASSES = 2,
    parameter int unsigned NUM_CELLS = 32,
    parameter bit EXACT_VICTIM = 1'b0,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES
) (
    input logic clk,
    input logic reset_request,

    // WRITE SLOT GRANTS
    input logic grant_valid,
    input slot_cell_t grant_cell,
    input logic buffer_ready,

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
    input logic queue_admission_response_valid,
    input logic queue_admission_response_done,
    input queue_id_t queue_admission_response_queue,
    input frame_desc_t queue_admission_response_frame,

    // CONFIGURATION
    input count_t [NUM_CLASSES-1:0] csr_class_limit,
    input logic csr_admission_reserve_valid,
    input queue_id_t csr_admission_reserve_queue,
    input count_t csr_admission_reserve_value,
    input logic csr_pushout_enable
);

  localparam int unsigned PROTECTED_CLASS = NUM_CLASSES - 1;
  localparam count_t PROTECTED_RESERVE = count_t'(NUM_CELLS / (8 * NUM_PORTS));

  // RESET
  // Reset comes from a register with an initial value rather than from an assumption, so both
  // builds start from one state and the solver can merge what they share.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  // WRITE SLOT
  // The ingress side of the slot is rebuilt here: grants enter s0, move to s1 when the slot is
  // empty or fires, and a cell fires on the reference build's answer.
  logic valid_s0_q;
  slot_cell_t cell_s0_q;
  logic valid_s1_q;
  slot_cell_t cell_s1_q;
  logic fire_s1;
  logic advance_s0;
  logic load_s0;

  logic ref_write;
  logic ref_drop;
  port_map_t ref_copies;
  charge_t ref_charge;
  logic rev_write;
  logic rev_drop;
  port_map_t rev_copies;
  charge_t rev_charge;

  assign fire_s1 = valid_s1_q && (ref_drop || (ref_write && buffer_ready));
  assign advance_s0 = !valid_s1_q || fire_s1;
  assign load_s0 = !valid_s0_q || advance_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0_q <= 1'b0;
      cell_s0_q <= '0;
      valid_s1_q <= 1'b0;
      cell_s1_q <= '0;
    end else begin
      if (advance_s0) begin
        valid_s1_q <= valid_s0_q;
        cell_s1_q <= cell_s0_q;
      end
      if (load_s0) begin
        valid_s0_q <= grant_valid;
        cell_s0_q <= grant_cell;
      end
    end
  end

  // FRAME IN FLIGHT PER PORT
  logic [NUM_PORTS-1:0] open_q;
  class_id_t [NUM_PORTS-1:0] open_class_q;
  frame_cells_t [NUM_PORTS-1:0] open_cells_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      open_class_q <= '0;
      open_cells_q <= '0;
    end else if (fire_s1) begin
      if (ref_drop || cell_s1_q.last) begin
        open_q[cell_s1_q.port] <= 1'b0;
      end else begin
        open_q[cell_s1_q.port] <= 1'b1;
      end
      if (cell_s1_q.first) begin
        open_class_q[cell_s1_q.port] <= cell_s1_q.class_id;
        open_cells_q[cell_s1_q.port] <= frame_cells_t'(1);
      end else begin
        open_cells_q[cell_s1_q.port] <= open_cells_q[cell_s1_q.port] + 1'b1;
      end
    end
  end

  // GRANT RULES
  // A granted port has no cell in s0 or s1, so its frame state above is final at the grant.
  logic grant_taken;
  port_id_t grant_port;

  assign grant_taken = grant_valid && load_s0;
  assign grant_port  = grant_cell.port;

  // Checks are sampled at the clock edge, so a simulation sees no partly updated cycle.
  always_ff @(posedge clk) begin
    if (grant_taken) begin
      assume (32'(grant_port) < NUM_PORTS);
      assume (!(valid_s0_q && cell_s0_q.port == grant_port));
      assume (!(valid_s1_q && cell_s1_q.port == grant_port));
      assume (32'(grant_cell.class_id) < NUM_CLASSES);
      assume ((grant_cell.destinations >> NUM_PORTS) == '0);
      assume (grant_cell.fill != '0 && 32'(grant_cell.fill) <= CELL_BYTES);
      assume (grant_cell.first == !open_q[grant_port]);
      if (grant_cell.first && !grant_cell.error) begin
        assume (grant_cell.destinations != '0);
      end
      if (!grant_cell.first) begin
        assume (grant_cell.class_id == open_class_q[grant_port]);
      end
      if (!grant_cell.first && 32'(open_cells_q[grant_port]) == MAX_FRAME_CELLS) begin
        assume (grant_cell.error);
      end
      if (!grant_cell.last && !grant_cell.error) begin
        assume (32'(grant_cell.fill) == CELL_BYTES);
      end
    end
  end

  // RESERVE REGISTERS
  // RESERVE is held here and changes one cycle after its write strobe, as the register block does.
  count_t [NUM_QUEUES-1:0] csr_reserve;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        csr_reserve[q] <= (q % NUM_CLASSES == PROTECTED_CLASS) ? PROTECTED_RESERVE : '0;
      end
    end else if (csr_admission_reserve_valid) begin
      csr_reserve[csr_admission_reserve_queue] <= csr_admission_reserve_value;
    end
  end

  // QUEUE NUMBERS IN RANGE
  always_ff @(posedge clk) begin
    assume (32'(replicator_queue_append_queue) < NUM_QUEUES);
    assume (32'(queue_egress_response_queue) < NUM_QUEUES);
    assume (32'(queue_admission_response_queue) < NUM_QUEUES);
    assume (32'(csr_admission_reserve_queue) < NUM_QUEUES);
    assume (32'(queue_admission_free_record.charge.target) < NUM_QUEUES);
  end

  // BOTH BUILDS
  logic ref_pushout_valid;
  queue_id_t ref_pushout_queue;
  count_t ref_held_cells;
  count_t ref_held_entries;
  queue_id_t ref_max_queue;
  count_t ref_max_key;
  logic ref_drop_valid;
  class_id_t ref_drop_class;
  port_map_t ref_drop_copies;

  logic rev_pushout_valid;
  queue_id_t rev_pushout_queue;
  count_t rev_held_cells;
  count_t rev_held_entries;
  queue_id_t rev_max_queue;
  count_t rev_max_key;
  logic rev_drop_valid;
  class_id_t rev_drop_class;
  port_map_t rev_drop_copies;

  ref_mlw_admission #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CLASSES (NUM_CLASSES),
      .NUM_CELLS   (NUM_CELLS),
      .EXACT_VICTIM(EXACT_VICTIM)
  ) u_ref (
      .clk                                   (clk),
      .rst_n                                 (rst_n),
      .ingress_admission_valid_s0            (valid_s0_q),
      .ingress_admission_cell_s0             (cell_s0_q),
      .ingress_admission_advance_s0          (advance_s0),
      .ingress_admission_valid_s1            (valid_s1_q),
      .ingress_admission_cell_s1             (cell_s1_q),
      .ingress_admission_fire_s1             (fire_s1),
      .admission_ingress_write_s1            (ref_write),
      .admission_ingress_drop_s1             (ref_drop),
      .admission_ingress_copies_s1           (ref_copies),
      .admission_ingress_charge_s1           (ref_charge),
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
      .queue_admission_free_record           (queue_admission_free_record),
      .queue_admission_pushout_counted       (queue_admission_pushout_counted),
      .queue_egress_response_valid           (queue_egress_response_valid),
      .queue_egress_response_done            (queue_egress_response_done),
      .queue_egress_response_queue           (queue_egress_response_queue),
      .queue_admission_pushout_ready         (queue_admission_pushout_ready),
      .admission_queue_pushout_valid         (ref_pushout_valid),
      .admission_queue_pushout_queue         (ref_pushout_queue),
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
      .admission_csr_held_cells              (ref_held_cells),
      .admission_csr_held_entries            (ref_held_entries),
      .admission_csr_max_queue               (ref_max_queue),
      .admission_csr_max_key                 (ref_max_key),
      .admission_csr_drop_valid              (ref_drop_valid),
      .admission_csr_drop_class              (ref_drop_class),
      .admission_csr_drop_copies             (ref_drop_copies)
  );

  rev_mlw_admission #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CLASSES (NUM_CLASSES),
      .NUM_CELLS   (NUM_CELLS),
      .EXACT_VICTIM(EXACT_VICTIM)
  ) u_rev (
      .clk                                   (clk),
      .rst_n                                 (rst_n),
      .ingress_admission_valid_s0            (valid_s0_q),
      .ingress_admission_cell_s0             (cell_s0_q),
      .ingress_admission_advance_s0          (advance_s0),
      .ingress_admission_valid_s1            (valid_s1_q),
      .ingress_admission_cell_s1             (cell_s1_q),
      .ingress_admission_fire_s1             (fire_s1),
      .admission_ingress_write_s1            (rev_write),
      .admission_ingress_drop_s1             (rev_drop),
      .admission_ingress_copies_s1           (rev_copies),
      .admission_ingress_charge_s1           (rev_charge),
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
      .queue_admission_free_record           (queue_admission_free_record),
      .queue_admission_pushout_counted       (queue_admission_pushout_counted),
      .queue_egress_response_valid           (queue_egress_response_valid),
      .queue_egress_response_done            (queue_egress_response_done),
      .queue_egress_response_queue           (queue_egress_response_queue),
      .queue_admission_pushout_ready         (queue_admission_pushout_ready),
      .admission_queue_pushout_valid         (rev_pushout_valid),
      .admission_queue_pushout_queue         (rev_pushout_queue),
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
      .admission_csr_held_cells              (rev_held_cells),
      .admission_csr_held_entries            (rev_held_entries),
      .admission_csr_max_queue               (rev_max_queue),
      .admission_csr_max_key                 (rev_max_key),
      .admission_csr_drop_valid              (rev_drop_valid),
      .admission_csr_drop_class              (rev_drop_class),
      .admission_csr_drop_copies             (rev_drop_copies)
  );

  // REACHED STIMULUS
  // Only a cover run checks these. They show that the assumptions leave the engine real work.
  logic fired_previous_q;
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    fired_previous_q <= rst_n && fire_s1;
    reset_seen_q <= reset_seen_q || (started_q && !rst_n);
  end

  always_comb begin
    if (rst_n) begin
      cover (fire_s1 && ref_write && cell_s1_q.first && !cell_s1_q.last);
      cover (fire_s1 && ref_write && !cell_s1_q.first && cell_s1_q.last);
      cover (fire_s1 && ref_drop && !cell_s1_q.error && !cell_s1_q.first);
      cover (fire_s1 && ref_drop && cell_s1_q.first && !cell_s1_q.error);
      cover (fire_s1 && fired_previous_q);
      cover (fire_s1 && ref_write && ref_charge.cells != '0);
      cover (ref_pushout_valid && queue_admission_pushout_ready);
      cover (ref_drop_valid);
      cover (ref_held_cells != ref_held_entries);
      cover (reset_seen_q && fire_s1 && ref_write);
    end
  end

  // OUTPUTS EQUAL
  // The copy mask and the charge are compared while the slot holds a cell, and the class and copies
  // of a drop statistic while it is valid, because outside those cycles no unit reads them.
  always_ff @(posedge clk) begin
    assert (rev_write == ref_write);
    assert (rev_drop == ref_drop);
    if (valid_s1_q) begin
      assert (rev_copies == ref_copies);
      assert (rev_charge == ref_charge);
    end
    assert (rev_pushout_valid == ref_pushout_valid);
    assert (rev_pushout_queue == ref_pushout_queue);
    assert (rev_held_cells == ref_held_cells);
    assert (rev_held_entries == ref_held_entries);
    assert (rev_max_queue == ref_max_queue);
    assert (rev_max_key == ref_max_key);
    assert (rev_drop_valid == ref_drop_valid);
    if (ref_drop_valid) begin
      assert (rev_drop_class == ref_drop_class);
      assert (rev_drop_copies == ref_drop_copies);
    end
  end

endmodule
