// Two-stage pipelined sum over queues of the reserve not yet consumed.
module mlw_held_sum
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 128,
    parameter int unsigned GROUP_SIZE = 16,
    localparam int unsigned NUM_GROUPS = (NUM_QUEUES + GROUP_SIZE - 1) / GROUP_SIZE,
    localparam int unsigned GROUP_SUM_W = COUNT_W + $clog2(GROUP_SIZE),
    localparam int unsigned SUM_W = COUNT_W + $clog2(NUM_QUEUES)
) (
    input logic clk,
    input logic rst_n,

    input count_t [NUM_QUEUES-1:0] reserve,
    input count_t [NUM_QUEUES-1:0] consumed,

    output logic [SUM_W-1:0] held_sum
);

  logic [NUM_GROUPS-1:0][GROUP_SUM_W-1:0] group_sum;
  logic [NUM_GROUPS-1:0][GROUP_SUM_W-1:0] group_sum_q;
  logic [SUM_W-1:0] total;

  // STAGE 1: UNUSED RESERVE PER QUEUE, SUMMED PER GROUP
  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      group_sum[group] = '0;
      for (int unsigned offset = 0; offset < GROUP_SIZE; offset++) begin
        int unsigned queue;
        queue = group * GROUP_SIZE + offset;
        if (queue < NUM_QUEUES && reserve[queue] > consumed[queue]) begin
          group_sum[group] = group_sum[group] + GROUP_SUM_W'(reserve[queue] - consumed[queue]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_sum_q <= '0;
    end else begin
      group_sum_q <= group_sum;
    end
  end

  // STAGE 2: TOTAL
  always_comb begin
    total = '0;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      total = total + SUM_W'(group_sum_q[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_sum <= '0;
    end else begin
      held_sum <= total;
    end
  end

endmodule
