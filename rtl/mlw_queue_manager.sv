// Queue manager: frame-copy lists, entry pool, frame records and the release pipeline.
module mlw_queue_manager
  import mlw_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned NUM_CLASSES = 8,
  parameter int unsigned NUM_CELLS = 4096,
  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES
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

  // CONFIGURATION
  input count_t [NUM_QUEUES-1:0] csr_reserve,

  // QUEUE STATE
  output count_t [NUM_QUEUES-1:0] queue_frames,
  output count_t [NUM_QUEUES-1:0] queue_length,
  output entry_desc_t [NUM_QUEUES-1:0] queue_head,
  output logic [NUM_QUEUES-1:0] queue_head_valid,
  output count_t queue_free_entries
);

endmodule
