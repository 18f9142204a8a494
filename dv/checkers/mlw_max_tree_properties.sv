// Exact maximum of the maximum tree, two cycles after its keys.
module mlw_max_tree_properties
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned LATENCY = 2
) (
    input logic clk,
    input logic rst_n,

    input count_t [NUM_QUEUES-1:0] queue_key,
    input logic [INDEX_W-1:0] max_queue
);

  count_t [NUM_QUEUES-1:0] key_delayed_1;
  count_t [NUM_QUEUES-1:0] key_delayed_2;
  logic [1:0] live_cycles;  // cycles out of reset, up to the tree latency

  always_ff @(posedge clk) begin
    key_delayed_1 <= queue_key;
    key_delayed_2 <= key_delayed_1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_cycles <= '0;
    end else if (live_cycles != 2'(LATENCY)) begin
      live_cycles <= live_cycles + 1'b1;
    end
  end

  // EXACT MAXIMUM, LOWEST INDEX ON TIES
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    a_max_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_cycles == 2'(LATENCY) |-> key_delayed_2[max_queue] >= key_delayed_2[queue]);

    if (queue < NUM_QUEUES - 1) begin : g_tie
      a_lowest_on_tie :
      assert property (@(posedge clk) disable iff (!rst_n)
          live_cycles == 2'(LATENCY) && INDEX_W'(queue) < max_queue |->
          key_delayed_2[max_queue] > key_delayed_2[queue]);
    end

    a_settled_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_cycles == 2'(LATENCY) && key_delayed_2 == queue_key && key_delayed_1 == queue_key |->
        queue_key[max_queue] >= queue_key[queue]);
  end

endmodule

bind mlw_max_tree mlw_max_tree_properties #(
    .NUM_QUEUES(NUM_QUEUES)
) u_properties (
    .clk      (clk),
    .rst_n    (rst_n),
    .queue_key(queue_key),
    .max_queue(max_queue)
);
