// Two-port (one read, one write) RAM wrapper.
module mlw_sram_2p #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input logic clk,
  input logic read_enable,
  input logic [ADDR_W-1:0] read_address,
  output logic [WIDTH-1:0] read_data,
  input logic write_enable,
  input logic [ADDR_W-1:0] write_address,
  input logic [WIDTH-1:0] write_data
);

endmodule
