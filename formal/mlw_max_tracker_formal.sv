// Formal harness of the Max tracker with every key, append and removal left free.
module mlw_max_tracker_formal
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 8,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned AGE_W = $clog2(NUM_QUEUES + 1)
) (
    input logic clk,

    input count_t [NUM_QUEUES-1:0] queue_key,
    input logic append_valid,
    input logic [INDEX_W-1:0] append_queue,
    input logic removal_valid,
    input logic [INDEX_W-1:0] removal_queue
);

  logic [INDEX_W-1:0] max_queue;
  logic [INDEX_W-1:0] runner_queue;
  logic [INDEX_W-1:0] scan_queue;

  // RESET IN THE FIRST CYCLE
  logic rst_n = 1'b0;
  logic live_previous = 1'b0;  // the tracker compared in the previous cycle

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    live_previous <= rst_n;
  end

  mlw_max_tracker #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_tracker (
      .clk          (clk),
      .rst_n        (rst_n),
      .queue_key    (queue_key),
      .append_valid (append_valid),
      .append_queue (append_queue),
      .removal_valid(removal_valid),
      .removal_queue(removal_queue),
      .max_queue    (max_queue),
      .runner_queue (runner_queue),
      .scan_queue   (scan_queue)
  );

  // KEY HISTORY
  // stable_cycles counts the earlier cycles, up to NUM_QUEUES, in which the tracker compared and
  // every key already had its present value.
  count_t [NUM_QUEUES-1:0] key_previous;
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
    stable_previous <= stable_cycles;
  end

  // CANDIDATES OF THE PREVIOUS CYCLE
  logic append_delayed_valid;
  logic [INDEX_W-1:0] append_delayed_queue;
  logic [INDEX_W-1:0] max_previous;
  logic [INDEX_W-1:0] runner_previous;
  logic [INDEX_W-1:0] scan_previous;
  logic removal_previous_valid;
  logic [INDEX_W-1:0] removal_previous_queue;
  logic append_previous_valid;
  logic [INDEX_W-1:0] append_previous_queue;

  always_ff @(posedge clk) begin
    append_delayed_valid <= rst_n && append_valid;
    append_delayed_queue <= append_queue;
    max_previous <= max_queue;
    runner_previous <= runner_queue;
    scan_previous <= scan_queue;
    removal_previous_valid <= removal_valid;
    removal_previous_queue <= removal_queue;
    append_previous_valid <= append_delayed_valid;
    append_previous_queue <= append_delayed_queue;
  end

  // Cycles since queue q was last compared by the scan, NUM_QUEUES when it is compared now
  function automatic logic [AGE_W-1:0] scan_age(logic [INDEX_W-1:0] queue);
    logic [AGE_W:0] distance;
    distance = (AGE_W + 1)'(scan_queue) + (AGE_W + 1)'(NUM_QUEUES) - (AGE_W + 1)'(queue);
    if (distance >= (AGE_W + 1)'(NUM_QUEUES)) begin
      distance = distance - (AGE_W + 1)'(NUM_QUEUES);
    end
    return (distance == '0) ? AGE_W'(NUM_QUEUES) : AGE_W'(distance);
  endfunction

  // STALENESS BOUND
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    always_comb begin
      if (rst_n) begin
        if (stable_cycles == AGE_W'(NUM_QUEUES)) begin
          a_max_true : assert (queue_key[max_queue] >= queue_key[queue]);
        end
        if (scan_age(INDEX_W'(queue)) <= stable_cycles) begin
          a_max_above_scanned : assert (queue_key[max_queue] >= queue_key[queue]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_scan_in_range : assert (32'(scan_queue) < NUM_QUEUES);
    end
  end

  // MAX AMONG THE COMPARED QUEUES
  always_comb begin
    if (live_previous) begin
      a_max_over_max : assert (key_previous[max_queue] >= key_previous[max_previous]);
      a_max_over_runner : assert (key_previous[max_queue] >= key_previous[runner_previous]);
      a_max_over_scan : assert (key_previous[max_queue] >= key_previous[scan_previous]);
      if (removal_previous_valid) begin
        a_max_over_removal :
        assert (key_previous[max_queue] >= key_previous[removal_previous_queue]);
      end
      if (append_previous_valid) begin
        a_max_over_append : assert (key_previous[max_queue] >= key_previous[append_previous_queue]);
      end
      a_max_is_candidate :
      assert (max_queue == max_previous || max_queue == runner_previous ||
          max_queue == scan_previous ||
          (removal_previous_valid && max_queue == removal_previous_queue) ||
          (append_previous_valid && max_queue == append_previous_queue));
    end
  end

  // THE BOUND IS TIGHT
  logic stale_one_short;

  always_comb begin
    stale_one_short = 1'b0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      if (queue_key[queue] > queue_key[max_queue]) begin
        stale_one_short = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_stale_one_short : cover (stable_cycles == AGE_W'(NUM_QUEUES - 1) && stale_one_short);
    end
  end

endmodule
