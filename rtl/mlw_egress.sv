// Egress schedulers, dequeue and read-slot arbiters, prefetch and serializers.
module mlw_egress
  import mlw_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned NUM_CLASSES = 8,
  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES
) (
  input logic clk,
  input logic rst_n,

  // EGRESS STREAMS
  output logic [NUM_PORTS-1:0] m_axis_tvalid,
  input logic [NUM_PORTS-1:0] m_axis_tready,
  output logic [NUM_PORTS-1:0][BEAT_BITS-1:0] m_axis_tdata,
  output logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] m_axis_tkeep,
  output logic [NUM_PORTS-1:0] m_axis_tlast,
  input logic [NUM_PORTS-1:0] egress_pause,

  // QUEUE STATE
  input count_t [NUM_QUEUES-1:0] queue_frames,
  input entry_desc_t [NUM_QUEUES-1:0] queue_head,
  input logic [NUM_QUEUES-1:0] queue_head_valid,

  // DEQUEUE
  output logic egress_queue_dequeue_valid,
  output queue_id_t egress_queue_dequeue_queue,
  output entry_id_t egress_queue_dequeue_entry,
  input logic queue_egress_response_valid,
  input logic queue_egress_response_done,
  input queue_id_t queue_egress_response_queue,
  input frame_desc_t queue_egress_response_frame,

  // CELL READ
  output logic egress_buffer_read_valid,
  output cell_id_t egress_buffer_read_cell,
  input cell_data_t buffer_egress_data,
  input cell_id_t buffer_egress_link,
  input logic buffer_egress_avoid_valid,
  input bank_id_t buffer_egress_avoid_bank,

  // RELEASE
  output logic egress_queue_release_valid,
  output cell_id_t egress_queue_release_frame,

  // CONFIGURATION
  input quantum_t [NUM_CLASSES-1:0] csr_quantum,

  // STATISTICS
  output logic [NUM_PORTS-1:0] egress_csr_frame
);

endmodule
