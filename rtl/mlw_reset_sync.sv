// Reset synchronizer: asserts asynchronously, releases on the clock.
module mlw_reset_sync (
  input logic clk,
  input logic rst_n,
  output logic rst_sync_n
);

endmodule
