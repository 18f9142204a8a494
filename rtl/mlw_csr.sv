// APB configuration, status and statistics registers.
module mlw_csr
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

  // APB
  input logic psel,
  input logic penable,
  input logic pwrite,
  input logic [APB_ADDR_W-1:0] paddr,
  input logic [APB_DATA_W-1:0] pwdata,
  output logic [APB_DATA_W-1:0] prdata,
  output logic pready,
  output logic pslverr,

  // CONFIGURATION
  output count_t [NUM_CLASSES-1:0] csr_class_limit,
  output count_t [NUM_QUEUES-1:0] csr_reserve,
  output logic csr_pushout_enable,
  output quantum_t [NUM_CLASSES-1:0] csr_quantum,

  // STATUS
  input count_t buffer_free_cells,
  input count_t queue_free_entries,
  input count_t admission_csr_held_cells,
  input count_t admission_csr_held_entries,
  input queue_id_t admission_csr_max_queue,
  input count_t admission_csr_max_key,
  input count_t [NUM_QUEUES-1:0] queue_length,

  // STATISTICS EVENTS
  input logic [NUM_PORTS-1:0] ingress_csr_frame,
  input logic [NUM_PORTS-1:0] ingress_csr_error_destination,
  input logic [NUM_PORTS-1:0] ingress_csr_error_length,
  input logic [NUM_PORTS-1:0] ingress_csr_error_keep,
  input logic [NUM_PORTS-1:0] egress_csr_frame,
  input logic admission_csr_drop_valid,
  input class_id_t admission_csr_drop_class,
  input port_map_t admission_csr_drop_copies,
  input logic queue_admission_response_valid,
  input logic queue_admission_response_done,
  input queue_id_t queue_admission_response_queue
);

endmodule
