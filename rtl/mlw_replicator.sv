// Multicast replicator: appends one copy of a completed frame per cycle.
module mlw_replicator
  import mlw_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned NUM_CLASSES = 8
) (
  input logic clk,
  input logic rst_n,

  // COMPLETED FRAMES
  input logic ingress_replicator_valid_s1,
  input replicate_t ingress_replicator_frame_s1,

  // APPENDS
  output logic replicator_queue_append_valid,
  output queue_id_t replicator_queue_append_queue,
  output frame_desc_t replicator_queue_append_frame,

  // SLOT RETURN
  output logic replicator_admission_release_valid,
  output logic replicator_admission_release_protected
);

endmodule
