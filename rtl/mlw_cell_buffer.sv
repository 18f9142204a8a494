// Banked cell buffer with link memory, per-bank free lists and the reclaim walker.
module mlw_cell_buffer
  import mlw_pkg::*;
#(
  parameter int unsigned NUM_CELLS = 4096
) (
  input logic clk,
  input logic rst_n,

  // CELL WRITE
  output logic buffer_ingress_ready_s1,
  output cell_id_t buffer_ingress_cell_s1,
  input logic ingress_buffer_write_s1,
  input cell_data_t ingress_buffer_data_s1,
  input logic ingress_buffer_link_s1,
  input cell_id_t ingress_buffer_link_cell_s1,

  // RELEASED CHAINS
  input logic ingress_buffer_chain_valid_s1,
  input chain_t ingress_buffer_chain_s1,
  input logic queue_buffer_chain_valid,
  input chain_t queue_buffer_chain,
  output logic buffer_queue_chain_pause,

  // CELL READ
  input logic egress_buffer_read_valid,
  input cell_id_t egress_buffer_read_cell,
  output cell_data_t buffer_egress_data,
  output cell_id_t buffer_egress_link,
  output logic buffer_egress_avoid_valid,
  output bank_id_t buffer_egress_avoid_bank,

  // STATUS
  output count_t buffer_free_cells
);

endmodule
