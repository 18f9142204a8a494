module mlw_axis_checker
  import mlw_tb_pkg::*;
#(
  parameter int unsigned USER_W = 1,
  parameter bit BLOCK_IS_MASTER = 1'b1
) (
  input logic clk,
  input int port,
  input logic rst_n,
  input logic in_reset,
  input logic armed,
  input longint cycle,
  input logic tvalid,
  input logic tready,
  input logic [63:0] tdata,
  input logic [7:0] tkeep,
  input logic tlast,
  input logic [USER_W-1:0] tuser,
  output int peak_stall
);

  // One copy of the code for all ports
  /* verilator no_inline_module */

  localparam string SIDE = BLOCK_IS_MASTER ? "egress" : "ingress";

  int stall;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) in_reset && armed |-> (BLOCK_IS_MASTER ? !tvalid : !tready))
  else
    fail($sformatf(
         "%s %0d: %s high at cycle %0d while the block is in reset",
         SIDE,
         port,
         BLOCK_IS_MASTER ? "tvalid" : "tready",
         cycle
         ));

  // HANDSHAKE
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) tvalid && !tready |=> tvalid)
  else fail($sformatf("%s %0d: tvalid dropped before tready at cycle %0d", SIDE, port, cycle));

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ))
  else
    fail($sformatf(
         "%s %0d: payload changed while waiting for tready at cycle %0d", SIDE, port, cycle));

  // KEEP FORM
  if (BLOCK_IS_MASTER) begin : g_master
    a_keep_form :
    assert property (@(posedge clk) disable iff (!rst_n || in_reset) tvalid |-> keep_well_formed(
        tkeep, tlast
    ))
    else
      fail($sformatf("egress %0d: tkeep %02h with tlast %0b at cycle %0d", port, tkeep, tlast, cycle
           ));
  end

  // Bounded ingress stall
  function automatic void count_stall();
    if (tvalid && !tready && !in_reset) stall++;
    else stall = 0;
    if (stall > peak_stall) peak_stall = stall;
    if (stall > setup.max_ingress_stall) begin
      fail($sformatf(
           "ingress %0d: tready held low for %0d cycles under tvalid at cycle %0d",
           port,
           stall,
           cycle
           ));
    end
  endfunction

  function automatic void clear();
    stall = 0;
    peak_stall = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear();
    else if (!BLOCK_IS_MASTER) count_stall();
  end

endmodule
