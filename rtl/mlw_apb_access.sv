// APB slave access stage with one wait state, shared by the register blocks.
module mlw_apb_access #(
    parameter int unsigned DATA_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic enable, // transfers are served only while high

    // BUS
    input logic psel,
    input logic penable,
    input logic pwrite,
    output logic [DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    // BLOCK
    output logic access_setup,  // setup cycle, the block registers its decode
    input logic access_error,
    input logic [DATA_W-1:0] access_read_data,
    output logic access_write  // second access cycle of a write that is not refused
);

  logic access_first;  // read data and the error are taken in this cycle

  assign access_setup = enable && psel && !penable;
  assign access_first = enable && psel && penable && !pready;

  // PREADY rises in the second access cycle, and a write lands at the edge that completes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready <= 1'b0;
      pslverr <= 1'b0;
      access_write <= 1'b0;
      prdata <= '0;
    end else begin
      pready <= access_first;
      pslverr <= access_first && access_error;
      access_write <= access_first && pwrite && !access_error;
      if (access_first) begin
        prdata <= (pwrite || access_error) ? '0 : access_read_data;
      end
    end
  end

endmodule
