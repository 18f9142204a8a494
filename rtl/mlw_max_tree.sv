// Exact heaviest queue from a two-stage pipelined maximum tree over all keys.
module mlw_max_tree
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned GROUP_SIZE = 8,
    localparam int unsigned NUM_GROUPS = (NUM_QUEUES + GROUP_SIZE - 1) / GROUP_SIZE,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1,
    localparam int unsigned OFFSET_W = $clog2(GROUP_SIZE)
) (
    input logic clk,
    input logic rst_n,

    input count_t [NUM_QUEUES-1:0] queue_key,

    output logic [INDEX_W-1:0] max_queue
);

  count_t [NUM_GROUPS-1:0][GROUP_SIZE-1:0] group_keys;
  count_t [NUM_GROUPS-1:0] group_key;
  logic [NUM_GROUPS-1:0][OFFSET_W-1:0] group_offset;
  count_t [NUM_GROUPS-1:0] group_key_q;
  logic [NUM_GROUPS-1:0][INDEX_W-1:0] group_queue_q;
  logic [GROUP_INDEX_W-1:0] winner_group;
  // verilator lint_off UNUSEDSIGNAL
  count_t winner_key;  // the key is read again from the queue state, so only the index is kept
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    group_keys = '0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      group_keys[queue/GROUP_SIZE][queue%GROUP_SIZE] = queue_key[queue];
    end
  end

  // STAGE 1: MAXIMUM PER GROUP
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    mlw_max_select #(
        .INPUTS(GROUP_SIZE)
    ) u_group_select (
        .key      (group_keys[group]),
        .max_index(group_offset[group]),
        .max_key  (group_key[group])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_key_q   <= '0;
      group_queue_q <= '0;
    end else begin
      group_key_q <= group_key;
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        group_queue_q[group] <= INDEX_W'(group * GROUP_SIZE) + INDEX_W'(group_offset[group]);
      end
    end
  end

  // STAGE 2: MAXIMUM OVER GROUPS
  if (NUM_GROUPS > 1) begin : g_final
    mlw_max_select #(
        .INPUTS(NUM_GROUPS)
    ) u_final_select (
        .key      (group_key_q),
        .max_index(winner_group),
        .max_key  (winner_key)
    );
  end else begin : g_single
    assign winner_group = '0;
    assign winner_key   = group_key_q[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_queue <= '0;
    end else begin
      max_queue <= group_queue_q[winner_group];
    end
  end

endmodule
