// Assertions and cover points on the shared APB access stage.
module mlw_apb_access_checker #(
    parameter int unsigned DATA_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [DATA_W-1:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic access_setup,
    input logic access_write
);

  int failures = 0;

  // Random initial state can hide the first falling edge of the reset
  logic armed = 1'b0;

  always_ff @(posedge clk) armed <= 1'b1;

  // HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n || !armed) pready |-> psel && penable)
  else begin
    failures++;
    $error("PREADY outside an access phase");
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed) pready |=> !pready)
  else begin
    failures++;
    $error("PREADY high for two cycles");
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed) enable && psel && penable && !pready |=> pready)
  else begin
    failures++;
    $error("no PREADY after the first access cycle");
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed) !enable |=> !pready)
  else begin
    failures++;
    $error("PREADY while the block is not running");
  end

  // RESPONSE
  assert property (@(posedge clk) disable iff (!rst_n || !armed) pslverr |-> pready)
  else begin
    failures++;
    $error("PSLVERR without PREADY");
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      pready && (pwrite || pslverr) |-> prdata == '0)
  else begin
    failures++;
    $error("PRDATA not zero for a write or an error");
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      access_write |-> pready && pwrite && !pslverr)
  else begin
    failures++;
    $error("write strobe outside an accepted write");
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      pready && pwrite && !pslverr |-> access_write)
  else begin
    failures++;
    $error("accepted write without its strobe");
  end

  // COVER POINTS
  apb_read_served : cover property (@(posedge clk) disable iff (!rst_n) pready && !pwrite && !pslverr);
  apb_read_refused : cover property (@(posedge clk) disable iff (!rst_n) pready && !pwrite && pslverr);
  apb_write_served : cover property (@(posedge clk) disable iff (!rst_n) access_write);
  apb_write_refused : cover property (@(posedge clk) disable iff (!rst_n) pready && pwrite && pslverr);
  apb_back_to_back : cover property (@(posedge clk) disable iff (!rst_n) pready ##1 access_setup);

endmodule

bind mlw_apb_access mlw_apb_access_checker #(
    .DATA_W(DATA_W)
) u_apb_access_checker (
    .*
);
