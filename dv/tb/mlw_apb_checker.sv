module mlw_apb_checker
  import mlw_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic in_reset,
  input logic armed,
  input longint cycle,
  input logic psel,
  input logic penable,
  input logic pwrite,
  input logic [15:0] paddr,
  input logic [31:0] pwdata,
  input logic pready,
  input logic pslverr,
  input logic [31:0] prdata
);

  a_ready_low_in_reset :
  assert property (@(posedge clk) in_reset && armed |-> !pready)
  else fail($sformatf("APB: PREADY high at cycle %0d while the block is in reset", cycle));

  a_ready_low_in_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |-> !pready)
  else fail($sformatf("APB: PREADY high in the setup phase at cycle %0d", cycle));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else fail($sformatf("APB: setup phase not followed by an access phase at cycle %0d", cycle));

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else fail($sformatf("APB: access phase changed before PREADY at cycle %0d", cycle));

  // Transfer trace for debugging, with +APB_TRACE
  bit trace;

  initial trace = $test$plusargs("APB_TRACE");

  always @(posedge clk) begin
    if (trace && psel) begin
      $display(
          "APB cycle %0d: psel %0b penable %0b pwrite %0b paddr %04h pwdata %08h pready %0b pslverr %0b prdata %08h",
          cycle, psel, penable, pwrite, paddr, pwdata, pready, pslverr, prdata);
    end
  end

endmodule
