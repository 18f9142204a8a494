// Max staleness bound and compare rule of the Max tracker.
module mlw_max_tracker_properties
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 128,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned AGE_W = $clog2(NUM_QUEUES + 1)
) (
    input logic clk,
    input logic rst_n,

    input count_t [NUM_QUEUES-1:0] queue_key,
    input logic removal_valid,
    input logic [INDEX_W-1:0] removal_queue,
    input logic append_valid_q,
    input logic [INDEX_W-1:0] append_queue_q,

    input logic [INDEX_W-1:0] max_queue,
    input logic [INDEX_W-1:0] runner_queue,
    input logic [INDEX_W-1:0] scan_queue
);

  // KEY HISTORY
  // stable_cycles counts the earlier cycles, up to NUM_QUEUES, in which the tracker compared and
  // every key already had its present value.
  count_t [NUM_QUEUES-1:0] key_previous;
  logic live_previous;
  logic [AGE_W-1:0] stable_previous;
  logic [AGE_W-1:0] stable_cycles;

  always_comb begin
    if (!live_previous || queue_key != key_previous) begin
      stable_cycles = '0;
    end else if (stable_previous == AGE_W'(NUM_QUEUES)) begin
      stable_cycles = AGE_W'(NUM_QUEUES);
    end else begin
      stable_cycles = stable_previous + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    key_previous <= queue_key;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_previous   <= 1'b0;
      stable_previous <= '0;
    end else begin
      live_previous   <= 1'b1;
      stable_previous <= stable_cycles;
    end
  end

  // STALENESS BOUND
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    a_max_true :
    assert property (@(posedge clk) disable iff (!rst_n)
        stable_cycles == AGE_W'(NUM_QUEUES) |-> queue_key[max_queue] >= queue_key[queue]);
  end

  a_scan_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(scan_queue) < NUM_QUEUES);

  // CANDIDATES OF THE PREVIOUS CYCLE
  logic [INDEX_W-1:0] max_previous;
  logic [INDEX_W-1:0] runner_previous;
  logic [INDEX_W-1:0] scan_previous;
  logic removal_previous_valid;
  logic [INDEX_W-1:0] removal_previous_queue;
  logic append_previous_valid;
  logic [INDEX_W-1:0] append_previous_queue;

  always_ff @(posedge clk) begin
    max_previous <= max_queue;
    runner_previous <= runner_queue;
    scan_previous <= scan_queue;
    removal_previous_valid <= removal_valid;
    removal_previous_queue <= removal_queue;
    append_previous_valid <= append_valid_q;
    append_previous_queue <= append_queue_q;
  end

  // MAX AMONG THE COMPARED QUEUES
  // A reset pulse between two edges leaves rst_n high at both, so live_previous guards these.
  a_max_over_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_previous |-> key_previous[max_queue] >= key_previous[max_previous]);

  a_max_over_runner :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_previous |-> key_previous[max_queue] >= key_previous[runner_previous]);

  a_max_over_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_previous |-> key_previous[max_queue] >= key_previous[scan_previous]);

  a_max_over_removal :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_previous && removal_previous_valid |->
      key_previous[max_queue] >= key_previous[removal_previous_queue]);

  a_max_over_append :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_previous && append_previous_valid |->
      key_previous[max_queue] >= key_previous[append_previous_queue]);

  a_max_is_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_previous |->
      max_queue == max_previous || max_queue == runner_previous || max_queue == scan_previous ||
      (removal_previous_valid && max_queue == removal_previous_queue) ||
      (append_previous_valid && max_queue == append_previous_queue));

endmodule

bind mlw_max_tracker mlw_max_tracker_properties #(
    .NUM_QUEUES(NUM_QUEUES)
) u_properties (
    .clk           (clk),
    .rst_n         (rst_n),
    .queue_key     (queue_key),
    .removal_valid (removal_valid),
    .removal_queue (removal_queue),
    .append_valid_q(append_valid_q),
    .append_queue_q(append_queue_q),
    .max_queue     (max_queue),
    .runner_queue  (runner_queue),
    .scan_queue    (scan_queue)
);
