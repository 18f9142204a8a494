// Reset synchronizer: asserts asynchronously, releases on the clock.
module mlw_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic release_n;  // first stage, may go metastable on release

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_n  <= 1'b0;
      rst_sync_n <= 1'b0;
    end else begin
      release_n  <= 1'b1;
      rst_sync_n <= release_n;
    end
  end

endmodule
