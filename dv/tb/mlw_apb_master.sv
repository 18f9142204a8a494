module mlw_apb_master
  import mlw_tb_pkg::*;
(
  input logic clk,
  input longint cycle,
  output logic psel,
  output logic penable,
  output logic pwrite,
  output logic [15:0] paddr,
  output logic [31:0] pwdata,
  input logic [31:0] prdata,
  input logic pready,
  input logic pslverr
);

  bit back_to_back;  // next setup phase right after PREADY, with psel held high

  initial begin
    back_to_back = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
  end

  // Call just after a rising edge. Every transfer must take exactly one wait state.
  task automatic transfer(input bit write, input int addr, input int data, output int read_data,
                          output bit error);
    int waits = 0;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr[15:0];
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) begin
      waits++;
      if (waits > 16) begin
        fail($sformatf(
             "APB: no PREADY for address %04h by cycle %0d%s",
             addr,
             cycle,
             back_to_back ? ", in a back-to-back transfer" : ""
             ));
      end
      @(posedge clk);
    end
    if (waits != 1) begin
      fail($sformatf("APB: access to %04h took %0d wait states, the interface has one", addr, waits
           ));
    end
    read_data = prdata;
    error = pslverr;

    // Drive psel once per edge: a second nonblocking write in the same step is not kept in order.
    penable <= 1'b0;
    if (!back_to_back) begin
      psel <= 1'b0;
      @(posedge clk);
    end
  endtask

  // Setup and access phases only, for a transfer that a reset is to cut. Call end_burst after it.
  task automatic begin_transfer(input bit write, input int addr, input int data);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr[15:0];
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
  endtask

  task automatic end_burst();
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

endmodule
