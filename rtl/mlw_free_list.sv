// Free cell indices of one bank: never-used indices first, then indices returned by the walker.
module mlw_free_list #(
    parameter int unsigned DEPTH = 1024,  // cells in the bank, a power of two
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned FREE_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATOR
    output logic ready,
    output logic [INDEX_W-1:0] index,
    input logic take,

    // RECLAIM WALKER
    input logic give,
    input logic [INDEX_W-1:0] give_index,

    output logic [FREE_W-1:0] free_count
);

  localparam int unsigned FIFO_COUNT_W = $clog2(DEPTH + 4);

  logic [FREE_W-1:0] fresh_index;  // DEPTH once every index has been handed out
  logic fresh_valid;
  logic fifo_pop;
  logic fifo_head_valid;
  logic [INDEX_W-1:0] fifo_head;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  assign fresh_valid = (fresh_index != FREE_W'(DEPTH));
  assign ready = fresh_valid || fifo_head_valid;
  assign index = fresh_valid ? fresh_index[INDEX_W-1:0] : fifo_head;
  assign fifo_pop = take && !fresh_valid;

  // FRESH COUNTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_index <= '0;
    end else if (take && fresh_valid) begin
      fresh_index <= fresh_index + 1'b1;
    end
  end

  // RETURNED INDICES
  mlw_ram_fifo #(
      .WIDTH     (INDEX_W),
      .DEPTH     (DEPTH),
      .PUSH_PORTS(1)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (give),
      .push_data (give_index),
      .pop       (fifo_pop),
      .head_valid(fifo_head_valid),
      .head_data (fifo_head),
      .count     (fifo_count)
  );

  assign free_count = FREE_W'(FIFO_COUNT_W'(DEPTH) - FIFO_COUNT_W'(fresh_index) + fifo_count);

endmodule
