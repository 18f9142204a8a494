// Ingress cell assembler: packs NUM_PORTS streams into cells and runs the write slot.
module mlw_ingress
  import mlw_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned NUM_CLASSES = 8,
  parameter int unsigned NUM_CELLS = 4096,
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

  // WRITE SLOT
  output logic ingress_admission_valid_s1,
  output slot_cell_t ingress_admission_cell_s1,
  output logic ingress_admission_fire_s1,
  input logic admission_ingress_write_s1,
  input logic admission_ingress_drop_s1,
  input port_map_t admission_ingress_copies_s1,
  input charge_t admission_ingress_charge_s1,

  // CELL WRITE
  input logic buffer_ingress_ready_s1,
  input cell_id_t buffer_ingress_cell_s1,
  output logic ingress_buffer_write_s1,
  output cell_data_t ingress_buffer_data_s1,
  output logic ingress_buffer_link_s1,
  output cell_id_t ingress_buffer_link_cell_s1,
  output logic ingress_buffer_chain_valid_s1,
  output chain_t ingress_buffer_chain_s1,

  // FRAME COMPLETION
  output logic ingress_queue_record_valid_s1,
  output cell_id_t ingress_queue_record_frame_s1,
  output frame_record_t ingress_queue_record_s1,
  output logic ingress_replicator_valid_s1,
  output replicate_t ingress_replicator_frame_s1,

  // STATISTICS
  output logic [NUM_PORTS-1:0] ingress_csr_frame,
  output logic [NUM_PORTS-1:0] ingress_csr_error_destination,
  output logic [NUM_PORTS-1:0] ingress_csr_error_length,
  output logic [NUM_PORTS-1:0] ingress_csr_error_keep
);

endmodule
