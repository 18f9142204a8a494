// Formal harness of the maximum tree with every key left free.
module mlw_max_tree_formal
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    localparam int unsigned GROUP_SIZE = 8,
    localparam int unsigned NUM_GROUPS = NUM_QUEUES / GROUP_SIZE,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned OFFSET_W = $clog2(GROUP_SIZE),
    localparam int unsigned LATENCY = 2
) (
    input logic clk,

    input count_t [NUM_QUEUES-1:0] queue_key,
    input logic [INDEX_W-1:0] watched_queue  // any queue, held for the whole trace
);

  logic [INDEX_W-1:0] max_queue;

  // RESET IN THE FIRST CYCLE
  logic rst_n = 1'b0;
  logic [1:0] live_cycles = '0;  // cycles out of reset, up to the tree latency

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    if (rst_n && live_cycles != 2'(LATENCY)) begin
      live_cycles <= live_cycles + 1'b1;
    end
  end

  mlw_max_tree #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .queue_key(queue_key),
      .max_queue(max_queue)
  );

  // KEYS OF TWO CYCLES AGO
  count_t [NUM_QUEUES-1:0] key_delayed_1;
  count_t [NUM_QUEUES-1:0] key_delayed_2;

  always_ff @(posedge clk) begin
    key_delayed_1 <= queue_key;
    key_delayed_2 <= key_delayed_1;
  end

  // WATCHED QUEUE
  logic [INDEX_W-1:0] watched_previous;

  always_ff @(posedge clk) begin
    watched_previous <= watched_queue;
  end

  always_comb begin
    if (rst_n) begin
      m_watched_held : assume (watched_queue == watched_previous);
    end
  end

  // GROUP STAGE
  // Stated on the keys of the previous cycle. The final stage then needs only the eight group
  // results, which keeps the solver off a 64-way transitive chain.
  logic [INDEX_W-OFFSET_W-1:0] watched_group;

  assign watched_group = watched_queue[INDEX_W-1:OFFSET_W];

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    always_comb begin
      if (live_cycles != '0) begin
        a_group_key :
        assert (u_tree.group_key_q[group] == key_delayed_1[u_tree.group_queue_q[group]]);
        a_group_member :
        assert (u_tree.group_queue_q[group][INDEX_W-1:OFFSET_W] == (INDEX_W - OFFSET_W)'(group));
      end
    end
  end

  always_comb begin
    if (live_cycles != '0) begin
      a_group_max : assert (u_tree.group_key_q[watched_group] >= key_delayed_1[watched_queue]);
      if (watched_queue < u_tree.group_queue_q[watched_group]) begin
        a_group_lowest_on_tie :
        assert (u_tree.group_key_q[watched_group] > key_delayed_1[watched_queue]);
      end
    end
  end

  // FINAL STAGE
  logic [INDEX_W-OFFSET_W-1:0] winner_group;
  count_t winner_key;
  count_t winner_key_q;

  assign winner_group = u_tree.winner_group;
  assign winner_key   = u_tree.group_key_q[winner_group];

  always_ff @(posedge clk) begin
    winner_key_q <= winner_key;
  end

  always_comb begin
    if (live_cycles != '0) begin
      a_winner_max : assert (winner_key >= u_tree.group_key_q[watched_group]);
      if (watched_group < winner_group) begin
        a_winner_lowest_on_tie : assert (winner_key > u_tree.group_key_q[watched_group]);
      end
      a_winner_key : assert (winner_key == key_delayed_1[u_tree.group_queue_q[winner_group]]);
    end
    if (live_cycles == 2'(LATENCY)) begin
      a_max_key : assert (key_delayed_2[max_queue] == winner_key_q);
    end
  end

  // EXACT MAXIMUM, LOWEST INDEX ON TIES
  // Stated on the keys of two cycles ago, which covers the settled case of keys unchanged over
  // the last three cycles.
  always_comb begin
    if (live_cycles == 2'(LATENCY)) begin
      a_max_exact : assert (key_delayed_2[max_queue] >= key_delayed_2[watched_queue]);
      if (watched_queue < max_queue) begin
        a_lowest_on_tie : assert (key_delayed_2[max_queue] > key_delayed_2[watched_queue]);
      end
      if (key_delayed_2 == queue_key && key_delayed_1 == queue_key) begin
        a_settled_max : assert (queue_key[max_queue] >= queue_key[watched_queue]);
      end
    end
  end

endmodule
