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

endmodule
