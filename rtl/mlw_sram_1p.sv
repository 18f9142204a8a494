// Single-port RAM wrapper.
module mlw_sram_1p #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input logic clk,
  input logic enable,
  input logic write,
  input logic [ADDR_W-1:0] address,
  input logic [WIDTH-1:0] write_data,
  output logic [WIDTH-1:0] read_data
);

endmodule
