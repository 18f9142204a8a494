// Bound checker of the RAM FIFO: order, occupancy and RAM port use.
module mlw_ram_fifo_checker #(
    parameter int unsigned WIDTH = 10,
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned PUSH_PORTS = 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 4),
    localparam int unsigned RAM_COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned RAMS = PUSH_PORTS,
    localparam int unsigned RAM_ADDR_W = $clog2(DEPTH / RAMS)
) (
    input logic clk,
    input logic rst_n,
    input logic [PUSH_PORTS-1:0] push,
    input logic [PUSH_PORTS-1:0][WIDTH-1:0] push_data,
    input logic pop,
    input logic head_valid,
    input logic [WIDTH-1:0] head_data,
    input logic [COUNT_W-1:0] count,
    input logic [1:0] held,
    input logic [RAM_COUNT_W-1:0] ram_count,
    input logic out_valid,
    input logic [1:0] ram_writes,
    input logic ram_read,
    input logic [RAMS-1:0] ram_read_enable,
    input logic [RAMS-1:0][RAM_ADDR_W-1:0] ram_read_address,
    input logic [RAMS-1:0] ram_write_enable,
    input logic [RAMS-1:0][RAM_ADDR_W-1:0] ram_write_address
);

  int unsigned failures = 0;
  logic [WIDTH-1:0] expected[$];  // entries in push order

  function automatic void fail(string message);
    failures++;
    $error("%s", message);
  endfunction

  // OCCUPANCY
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else fail("pop of an empty FIFO");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      count == COUNT_W'(ram_count) + COUNT_W'(out_valid) + COUNT_W'(held))
  else fail("count differs from the entries held");

  a_ram_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(ram_count) + 32'(ram_writes) - 32'(ram_read) <= DEPTH)
  else fail("RAM overflow");

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 2'd2)
  else fail("flop buffer overflow");

  a_ram_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> ram_count != '0)
  else fail("read of an empty RAM");

  // RAM PORTS
  for (genvar ram = 0; ram < RAMS; ram++) begin : g_ram
    a_no_collision :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(ram_read_enable[ram] && ram_write_enable[ram] &&
          ram_read_address[ram] == ram_write_address[ram]))
    else fail("RAM read and written at one address in one cycle");
  end

  // ORDER AND DATA
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop && head_valid) begin
        if (expected.size() == 0) begin
          fail("pop with no entry in the shadow queue");
        end else begin
          if (head_data !== expected[0]) begin
            fail($sformatf("head %h, expected %h", head_data, expected[0]));
          end
          void'(expected.pop_front());
        end
      end
      for (int unsigned port = 0; port < PUSH_PORTS; port++) begin
        if (push[port]) begin
          expected.push_back(push_data[port]);
        end
      end
    end
  end

endmodule

bind mlw_ram_fifo mlw_ram_fifo_checker #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .PUSH_PORTS(PUSH_PORTS)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .push             (push),
    .push_data        (push_data),
    .pop              (pop),
    .head_valid       (head_valid),
    .head_data        (head_data),
    .count            (count),
    .held             (held),
    .ram_count        (ram_count),
    .out_valid        (out_valid),
    .ram_writes       (ram_writes),
    .ram_read         (ram_read),
    .ram_read_enable  (ram_read_enable),
    .ram_read_address (ram_read_address),
    .ram_write_enable (ram_write_enable),
    .ram_write_address(ram_write_address)
);
