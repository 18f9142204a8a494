// Queue manager: frame-copy lists, entry pool, frame records and the release pipeline.
module mlw_queue_manager
  import mlw_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    parameter  int unsigned NUM_CELLS   = 4096,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input logic clk,
    input logic rst_n,

    // APPEND PORT
    input logic replicator_queue_append_valid,
    input queue_id_t replicator_queue_append_queue,
    input frame_desc_t replicator_queue_append_frame,

    // DEQUEUE PORT
    input logic egress_queue_dequeue_valid,
    input queue_id_t egress_queue_dequeue_queue,
    input entry_id_t egress_queue_dequeue_entry,
    output logic queue_egress_response_valid,
    output logic queue_egress_response_done,
    output queue_id_t queue_egress_response_queue,
    output frame_desc_t queue_egress_response_frame,

    // PUSHOUT PORT
    output logic queue_admission_pushout_ready,
    input logic admission_queue_pushout_valid,
    input queue_id_t admission_queue_pushout_queue,
    output logic queue_admission_response_valid,
    output logic queue_admission_response_done,
    output queue_id_t queue_admission_response_queue,
    output frame_desc_t queue_admission_response_frame,

    // FRAME RECORDS
    input logic ingress_queue_record_valid_s1,
    input cell_id_t ingress_queue_record_frame_s1,
    input frame_record_t ingress_queue_record_s1,

    // RELEASES
    input logic egress_queue_release_valid,
    input cell_id_t egress_queue_release_frame,
    output logic queue_buffer_chain_valid,
    output chain_t queue_buffer_chain,
    input logic buffer_queue_chain_pause,
    output logic queue_admission_free_valid,
    output frame_record_t queue_admission_free_record,
    output logic queue_admission_pushout_counted,

    // CONFIGURATION
    input count_t [NUM_QUEUES-1:0] csr_reserve,

    // QUEUE STATE
    output count_t [NUM_QUEUES-1:0] queue_frames,
    output count_t [NUM_QUEUES-1:0] queue_length,
    output entry_desc_t [NUM_QUEUES-1:0] queue_head,
    output logic [NUM_QUEUES-1:0] queue_head_valid,
    output count_t queue_free_entries
);

  // ENTRY POOL
  // verilator lint_off UNUSEDSIGNAL
  logic pool_state_available;  // read only by the bound checker
  // verilator lint_on UNUSEDSIGNAL
  entry_id_t pool_state_entry;

  // REMOVED COPIES
  logic state_pool_dequeue_valid;
  entry_id_t state_pool_dequeue_entry;
  logic state_pool_pushout_valid;
  entry_id_t state_pool_pushout_entry;
  logic state_release_valid;
  cell_id_t state_release_frame;
  logic release_state_pushout_ready;

  assign queue_admission_pushout_ready = release_state_pushout_ready;

  mlw_queue_state #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_CELLS  (NUM_CELLS)
  ) u_queue_state (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .replicator_queue_append_valid (replicator_queue_append_valid),
      .replicator_queue_append_queue (replicator_queue_append_queue),
      .replicator_queue_append_frame (replicator_queue_append_frame),
      .pool_state_entry              (pool_state_entry),
      .egress_queue_dequeue_valid    (egress_queue_dequeue_valid),
      .egress_queue_dequeue_queue    (egress_queue_dequeue_queue),
      .egress_queue_dequeue_entry    (egress_queue_dequeue_entry),
      .queue_egress_response_valid   (queue_egress_response_valid),
      .queue_egress_response_done    (queue_egress_response_done),
      .queue_egress_response_queue   (queue_egress_response_queue),
      .queue_egress_response_frame   (queue_egress_response_frame),
      .release_state_pushout_ready   (release_state_pushout_ready),
      .admission_queue_pushout_valid (admission_queue_pushout_valid),
      .admission_queue_pushout_queue (admission_queue_pushout_queue),
      .queue_admission_response_valid(queue_admission_response_valid),
      .queue_admission_response_done (queue_admission_response_done),
      .queue_admission_response_queue(queue_admission_response_queue),
      .queue_admission_response_frame(queue_admission_response_frame),
      .state_pool_dequeue_valid      (state_pool_dequeue_valid),
      .state_pool_dequeue_entry      (state_pool_dequeue_entry),
      .state_pool_pushout_valid      (state_pool_pushout_valid),
      .state_pool_pushout_entry      (state_pool_pushout_entry),
      .state_release_valid           (state_release_valid),
      .state_release_frame           (state_release_frame),
      .csr_reserve                   (csr_reserve),
      .queue_frames                  (queue_frames),
      .queue_length                  (queue_length),
      .queue_head                    (queue_head),
      .queue_head_valid              (queue_head_valid)
  );

  mlw_entry_pool #(
      .NUM_CELLS(NUM_CELLS)
  ) u_entry_pool (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .state_pool_allocate     (replicator_queue_append_valid),
      .pool_state_available    (pool_state_available),
      .pool_state_entry        (pool_state_entry),
      .state_pool_dequeue_valid(state_pool_dequeue_valid),
      .state_pool_dequeue_entry(state_pool_dequeue_entry),
      .state_pool_pushout_valid(state_pool_pushout_valid),
      .state_pool_pushout_entry(state_pool_pushout_entry),
      .queue_free_entries      (queue_free_entries)
  );

  mlw_release_pipeline #(
      .NUM_CELLS(NUM_CELLS)
  ) u_release_pipeline (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .ingress_queue_record_valid_s1  (ingress_queue_record_valid_s1),
      .ingress_queue_record_frame_s1  (ingress_queue_record_frame_s1),
      .ingress_queue_record_s1        (ingress_queue_record_s1),
      .egress_queue_release_valid     (egress_queue_release_valid),
      .egress_queue_release_frame     (egress_queue_release_frame),
      .state_release_valid            (state_release_valid),
      .state_release_frame            (state_release_frame),
      .release_state_pushout_ready    (release_state_pushout_ready),
      .queue_buffer_chain_valid       (queue_buffer_chain_valid),
      .queue_buffer_chain             (queue_buffer_chain),
      .buffer_queue_chain_pause       (buffer_queue_chain_pause),
      .queue_admission_free_valid     (queue_admission_free_valid),
      .queue_admission_free_record    (queue_admission_free_record),
      .queue_admission_pushout_counted(queue_admission_pushout_counted)
  );

endmodule
