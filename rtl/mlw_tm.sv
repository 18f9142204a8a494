// Traffic manager top level: NUM_PORTS AXI4-Stream ports in and out around one shared cell buffer.
module mlw_tm
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned NUM_CELLS = 4096,
    parameter bit EXACT_VICTIM = 1'b0,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned CLASS_BITS = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int unsigned TUSER_W = CLASS_BITS + NUM_PORTS
) (
    input logic clk,
    input logic rst_n,

    // INGRESS STREAMS
    input logic [NUM_PORTS-1:0] s_axis_tvalid,
    output logic [NUM_PORTS-1:0] s_axis_tready,
    input logic [NUM_PORTS-1:0][BEAT_BITS-1:0] s_axis_tdata,
    input logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] s_axis_tkeep,
    input logic [NUM_PORTS-1:0] s_axis_tlast,
    input logic [NUM_PORTS-1:0][TUSER_W-1:0] s_axis_tuser,

    // EGRESS STREAMS
    output logic [NUM_PORTS-1:0] m_axis_tvalid,
    input logic [NUM_PORTS-1:0] m_axis_tready,
    output logic [NUM_PORTS-1:0][BEAT_BITS-1:0] m_axis_tdata,
    output logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] m_axis_tkeep,
    output logic [NUM_PORTS-1:0] m_axis_tlast,
    input logic [NUM_PORTS-1:0] egress_pause,

    // APB
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr
);

  // RESET
  logic rst_sync_n;

  // WRITE SLOT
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
  logic buffer_ingress_ready_s1;
  cell_id_t buffer_ingress_cell_s1;
  logic ingress_buffer_write_s1;
  cell_data_t ingress_buffer_data_s1;
  logic ingress_buffer_link_s1;
  cell_id_t ingress_buffer_link_cell_s1;
  logic ingress_buffer_chain_valid_s1;
  chain_t ingress_buffer_chain_s1;
  logic ingress_queue_record_valid_s1;
  cell_id_t ingress_queue_record_frame_s1;
  frame_record_t ingress_queue_record_s1;
  logic ingress_replicator_valid_s1;
  replicate_t ingress_replicator_frame_s1;

  // APPENDS
  logic replicator_queue_append_valid;
  queue_id_t replicator_queue_append_queue;
  frame_desc_t replicator_queue_append_frame;
  logic replicator_admission_release_valid;
  logic replicator_admission_release_protected;

  // DEQUEUE AND READ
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

  // PUSHOUT AND RELEASE
  logic queue_admission_pushout_ready;
  logic admission_queue_pushout_valid;
  queue_id_t admission_queue_pushout_queue;
  logic queue_admission_response_valid;
  logic queue_admission_response_done;
  queue_id_t queue_admission_response_queue;
  frame_desc_t queue_admission_response_frame;
  logic queue_buffer_chain_valid;
  chain_t queue_buffer_chain;
  logic buffer_queue_chain_pause;
  logic queue_admission_free_valid;
  frame_record_t queue_admission_free_record;
  logic queue_admission_pushout_counted;

  // STATE AND STATUS
  count_t buffer_free_cells;
  count_t queue_free_entries;
  count_t [NUM_QUEUES-1:0] queue_frames;
  count_t [NUM_QUEUES-1:0] queue_length;
  entry_desc_t [NUM_QUEUES-1:0] queue_head;
  logic [NUM_QUEUES-1:0] queue_head_valid;
  count_t admission_csr_held_cells;
  count_t admission_csr_held_entries;
  queue_id_t admission_csr_max_queue;
  count_t admission_csr_max_key;

  // CONFIGURATION
  count_t [NUM_CLASSES-1:0] csr_class_limit;
  count_t [NUM_QUEUES-1:0] csr_reserve;
  logic csr_admission_reserve_valid;
  queue_id_t csr_admission_reserve_queue;
  count_t csr_admission_reserve_value;
  logic csr_pushout_enable;
  quantum_t [NUM_CLASSES-1:0] csr_quantum;

  // STATISTICS EVENTS
  logic [NUM_PORTS-1:0] ingress_csr_frame;
  logic [NUM_PORTS-1:0] ingress_csr_error_destination;
  logic [NUM_PORTS-1:0] ingress_csr_error_length;
  logic [NUM_PORTS-1:0] ingress_csr_error_keep;
  logic [NUM_PORTS-1:0] egress_csr_frame;
  logic admission_csr_drop_valid;
  class_id_t admission_csr_drop_class;
  port_map_t admission_csr_drop_copies;

  mlw_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  mlw_ingress #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_CELLS  (NUM_CELLS)
  ) u_ingress (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .s_axis_tvalid                (s_axis_tvalid),
      .s_axis_tready                (s_axis_tready),
      .s_axis_tdata                 (s_axis_tdata),
      .s_axis_tkeep                 (s_axis_tkeep),
      .s_axis_tlast                 (s_axis_tlast),
      .s_axis_tuser                 (s_axis_tuser),
      .ingress_admission_valid_s0   (ingress_admission_valid_s0),
      .ingress_admission_cell_s0    (ingress_admission_cell_s0),
      .ingress_admission_advance_s0 (ingress_admission_advance_s0),
      .ingress_admission_valid_s1   (ingress_admission_valid_s1),
      .ingress_admission_cell_s1    (ingress_admission_cell_s1),
      .ingress_admission_fire_s1    (ingress_admission_fire_s1),
      .admission_ingress_write_s1   (admission_ingress_write_s1),
      .admission_ingress_drop_s1    (admission_ingress_drop_s1),
      .admission_ingress_copies_s1  (admission_ingress_copies_s1),
      .admission_ingress_charge_s1  (admission_ingress_charge_s1),
      .buffer_ingress_ready_s1      (buffer_ingress_ready_s1),
      .buffer_ingress_cell_s1       (buffer_ingress_cell_s1),
      .ingress_buffer_write_s1      (ingress_buffer_write_s1),
      .ingress_buffer_data_s1       (ingress_buffer_data_s1),
      .ingress_buffer_link_s1       (ingress_buffer_link_s1),
      .ingress_buffer_link_cell_s1  (ingress_buffer_link_cell_s1),
      .ingress_buffer_chain_valid_s1(ingress_buffer_chain_valid_s1),
      .ingress_buffer_chain_s1      (ingress_buffer_chain_s1),
      .ingress_queue_record_valid_s1(ingress_queue_record_valid_s1),
      .ingress_queue_record_frame_s1(ingress_queue_record_frame_s1),
      .ingress_queue_record_s1      (ingress_queue_record_s1),
      .ingress_replicator_valid_s1  (ingress_replicator_valid_s1),
      .ingress_replicator_frame_s1  (ingress_replicator_frame_s1),
      .ingress_csr_frame            (ingress_csr_frame),
      .ingress_csr_error_destination(ingress_csr_error_destination),
      .ingress_csr_error_length     (ingress_csr_error_length),
      .ingress_csr_error_keep       (ingress_csr_error_keep)
  );

  mlw_cell_buffer #(
      .NUM_CELLS(NUM_CELLS)
  ) u_cell_buffer (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .buffer_ingress_ready_s1      (buffer_ingress_ready_s1),
      .buffer_ingress_cell_s1       (buffer_ingress_cell_s1),
      .ingress_buffer_write_s1      (ingress_buffer_write_s1),
      .ingress_buffer_data_s1       (ingress_buffer_data_s1),
      .ingress_buffer_link_s1       (ingress_buffer_link_s1),
      .ingress_buffer_link_cell_s1  (ingress_buffer_link_cell_s1),
      .ingress_buffer_chain_valid_s1(ingress_buffer_chain_valid_s1),
      .ingress_buffer_chain_s1      (ingress_buffer_chain_s1),
      .queue_buffer_chain_valid     (queue_buffer_chain_valid),
      .queue_buffer_chain           (queue_buffer_chain),
      .buffer_queue_chain_pause     (buffer_queue_chain_pause),
      .egress_buffer_read_valid     (egress_buffer_read_valid),
      .egress_buffer_read_cell      (egress_buffer_read_cell),
      .buffer_egress_data           (buffer_egress_data),
      .buffer_egress_link           (buffer_egress_link),
      .buffer_egress_avoid_valid    (buffer_egress_avoid_valid),
      .buffer_egress_avoid_bank     (buffer_egress_avoid_bank),
      .buffer_free_cells            (buffer_free_cells)
  );

  mlw_queue_manager #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_CELLS  (NUM_CELLS)
  ) u_queue_manager (
      .clk                            (clk),
      .rst_n                          (rst_sync_n),
      .replicator_queue_append_valid  (replicator_queue_append_valid),
      .replicator_queue_append_queue  (replicator_queue_append_queue),
      .replicator_queue_append_frame  (replicator_queue_append_frame),
      .egress_queue_dequeue_valid     (egress_queue_dequeue_valid),
      .egress_queue_dequeue_queue     (egress_queue_dequeue_queue),
      .egress_queue_dequeue_entry     (egress_queue_dequeue_entry),
      .queue_egress_response_valid    (queue_egress_response_valid),
      .queue_egress_response_done     (queue_egress_response_done),
      .queue_egress_response_queue    (queue_egress_response_queue),
      .queue_egress_response_frame    (queue_egress_response_frame),
      .queue_admission_pushout_ready  (queue_admission_pushout_ready),
      .admission_queue_pushout_valid  (admission_queue_pushout_valid),
      .admission_queue_pushout_queue  (admission_queue_pushout_queue),
      .queue_admission_response_valid (queue_admission_response_valid),
      .queue_admission_response_done  (queue_admission_response_done),
      .queue_admission_response_queue (queue_admission_response_queue),
      .queue_admission_response_frame (queue_admission_response_frame),
      .ingress_queue_record_valid_s1  (ingress_queue_record_valid_s1),
      .ingress_queue_record_frame_s1  (ingress_queue_record_frame_s1),
      .ingress_queue_record_s1        (ingress_queue_record_s1),
      .egress_queue_release_valid     (egress_queue_release_valid),
      .egress_queue_release_frame     (egress_queue_release_frame),
      .queue_buffer_chain_valid       (queue_buffer_chain_valid),
      .queue_buffer_chain             (queue_buffer_chain),
      .buffer_queue_chain_pause       (buffer_queue_chain_pause),
      .queue_admission_free_valid     (queue_admission_free_valid),
      .queue_admission_free_record    (queue_admission_free_record),
      .queue_admission_pushout_counted(queue_admission_pushout_counted),
      .csr_reserve                    (csr_reserve),
      .queue_frames                   (queue_frames),
      .queue_length                   (queue_length),
      .queue_head                     (queue_head),
      .queue_head_valid               (queue_head_valid),
      .queue_free_entries             (queue_free_entries)
  );

  mlw_replicator #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_replicator (
      .clk                                   (clk),
      .rst_n                                 (rst_sync_n),
      .ingress_replicator_valid_s1           (ingress_replicator_valid_s1),
      .ingress_replicator_frame_s1           (ingress_replicator_frame_s1),
      .replicator_queue_append_valid         (replicator_queue_append_valid),
      .replicator_queue_append_queue         (replicator_queue_append_queue),
      .replicator_queue_append_frame         (replicator_queue_append_frame),
      .replicator_admission_release_valid    (replicator_admission_release_valid),
      .replicator_admission_release_protected(replicator_admission_release_protected)
  );

  mlw_admission #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CLASSES (NUM_CLASSES),
      .NUM_CELLS   (NUM_CELLS),
      .EXACT_VICTIM(EXACT_VICTIM)
  ) u_admission (
      .clk                                   (clk),
      .rst_n                                 (rst_sync_n),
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
      .queue_admission_free_record           (queue_admission_free_record),
      .queue_admission_pushout_counted       (queue_admission_pushout_counted),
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

  mlw_egress #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_egress (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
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

  mlw_csr #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CLASSES (NUM_CLASSES),
      .NUM_CELLS   (NUM_CELLS),
      .EXACT_VICTIM(EXACT_VICTIM)
  ) u_csr (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .psel                          (psel),
      .penable                       (penable),
      .pwrite                        (pwrite),
      .paddr                         (paddr),
      .pwdata                        (pwdata),
      .prdata                        (prdata),
      .pready                        (pready),
      .pslverr                       (pslverr),
      .csr_class_limit               (csr_class_limit),
      .csr_reserve                   (csr_reserve),
      .csr_admission_reserve_valid   (csr_admission_reserve_valid),
      .csr_admission_reserve_queue   (csr_admission_reserve_queue),
      .csr_admission_reserve_value   (csr_admission_reserve_value),
      .csr_pushout_enable            (csr_pushout_enable),
      .csr_quantum                   (csr_quantum),
      .buffer_free_cells             (buffer_free_cells),
      .queue_free_entries            (queue_free_entries),
      .admission_csr_held_cells      (admission_csr_held_cells),
      .admission_csr_held_entries    (admission_csr_held_entries),
      .admission_csr_max_queue       (admission_csr_max_queue),
      .admission_csr_max_key         (admission_csr_max_key),
      .queue_length                  (queue_length),
      .ingress_csr_frame             (ingress_csr_frame),
      .ingress_csr_error_destination (ingress_csr_error_destination),
      .ingress_csr_error_length      (ingress_csr_error_length),
      .ingress_csr_error_keep        (ingress_csr_error_keep),
      .egress_csr_frame              (egress_csr_frame),
      .admission_csr_drop_valid      (admission_csr_drop_valid),
      .admission_csr_drop_class      (admission_csr_drop_class),
      .admission_csr_drop_copies     (admission_csr_drop_copies),
      .queue_admission_response_valid(queue_admission_response_valid),
      .queue_admission_response_done (queue_admission_response_done),
      .queue_admission_response_queue(queue_admission_response_queue)
  );

endmodule
