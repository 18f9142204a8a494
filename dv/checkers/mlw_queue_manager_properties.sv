// Entry ownership and removal from non-empty queues in the queue manager.
module mlw_queue_manager_properties
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned NUM_CELLS = 4096,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned QUEUE_INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned ENTRY_ADDR_W = $clog2(NUM_CELLS)
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Ids arrive at full width, and a smaller build uses only their low bits.
    input logic replicator_queue_append_valid,
    input queue_id_t replicator_queue_append_queue,
    input entry_id_t pool_state_entry,
    input queue_id_t egress_queue_dequeue_queue,
    input queue_id_t admission_queue_pushout_queue,
    input logic state_pool_dequeue_valid,
    input entry_id_t state_pool_dequeue_entry,
    input logic state_pool_pushout_valid,
    input entry_id_t state_pool_pushout_entry,
    // verilator lint_on UNUSEDSIGNAL

    input count_t [NUM_QUEUES-1:0] queue_frames,
    input count_t queue_free_entries
);

  logic [QUEUE_INDEX_W-1:0] append_queue;
  logic [QUEUE_INDEX_W-1:0] dequeue_queue;
  logic [QUEUE_INDEX_W-1:0] pushout_queue;
  logic [ ENTRY_ADDR_W-1:0] new_entry;
  logic [ ENTRY_ADDR_W-1:0] dequeue_removed;
  logic [ ENTRY_ADDR_W-1:0] pushout_removed;

  assign append_queue = replicator_queue_append_queue[QUEUE_INDEX_W-1:0];
  assign dequeue_queue = egress_queue_dequeue_queue[QUEUE_INDEX_W-1:0];
  assign pushout_queue = admission_queue_pushout_queue[QUEUE_INDEX_W-1:0];
  assign new_entry = pool_state_entry[ENTRY_ADDR_W-1:0];
  assign dequeue_removed = state_pool_dequeue_entry[ENTRY_ADDR_W-1:0];
  assign pushout_removed = state_pool_pushout_entry[ENTRY_ADDR_W-1:0];

  // SHADOW OF THE ENTRIES
  logic [NUM_CELLS-1:0] in_queue;
  logic [NUM_CELLS-1:0][QUEUE_INDEX_W-1:0] entry_queue;
  count_t [NUM_QUEUES-1:0] shadow_frames;
  count_t queued_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_queue <= '0;
      shadow_frames <= '0;
      queued_count <= '0;
    end else begin
      logic   [ NUM_CELLS-1:0] in_queue_next;
      count_t [NUM_QUEUES-1:0] frames_next;

      in_queue_next = in_queue;
      frames_next   = shadow_frames;
      if (state_pool_dequeue_valid) begin
        in_queue_next[dequeue_removed] = 1'b0;
        frames_next[dequeue_queue] = frames_next[dequeue_queue] - 1'b1;
      end
      if (state_pool_pushout_valid) begin
        in_queue_next[pushout_removed] = 1'b0;
        frames_next[pushout_queue] = frames_next[pushout_queue] - 1'b1;
      end
      if (replicator_queue_append_valid) begin
        in_queue_next[new_entry]  = 1'b1;
        frames_next[append_queue] = frames_next[append_queue] + 1'b1;
        entry_queue[new_entry] <= append_queue;
      end
      in_queue <= in_queue_next;
      shadow_frames <= frames_next;
      queued_count <= queued_count + count_t'(replicator_queue_append_valid) -
          count_t'(state_pool_dequeue_valid) - count_t'(state_pool_pushout_valid);
    end
  end

  // EXCLUSIVE ENTRIES
  a_entry_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      replicator_queue_append_valid |->
      32'(pool_state_entry) < NUM_CELLS && !in_queue[new_entry]);

  a_dequeue_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_pool_dequeue_valid |->
      in_queue[dequeue_removed] && entry_queue[dequeue_removed] == dequeue_queue);

  a_pushout_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_pool_pushout_valid |->
      in_queue[pushout_removed] && entry_queue[pushout_removed] == pushout_queue);

  a_two_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_pool_dequeue_valid && state_pool_pushout_valid |-> dequeue_removed != pushout_removed);

  a_entry_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_t'(queue_free_entries + queued_count) == count_t'(NUM_CELLS));

  // NO REMOVAL FROM AN EMPTY QUEUE
  a_frames_match :
  assert property (@(posedge clk) disable iff (!rst_n) queue_frames == shadow_frames);

  a_dequeue_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_pool_dequeue_valid |-> shadow_frames[dequeue_queue] != '0);

  a_pushout_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_pool_pushout_valid |-> shadow_frames[pushout_queue] != '0);

  a_pushout_not_protected :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_pool_pushout_valid |-> 32'(pushout_queue) % NUM_CLASSES != NUM_CLASSES - 1);

endmodule

bind mlw_queue_manager mlw_queue_manager_properties #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CLASSES(NUM_CLASSES),
    .NUM_CELLS  (NUM_CELLS)
) u_properties (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .replicator_queue_append_valid(replicator_queue_append_valid),
    .replicator_queue_append_queue(replicator_queue_append_queue),
    .pool_state_entry             (pool_state_entry),
    .egress_queue_dequeue_queue   (egress_queue_dequeue_queue),
    .admission_queue_pushout_queue(admission_queue_pushout_queue),
    .state_pool_dequeue_valid     (state_pool_dequeue_valid),
    .state_pool_dequeue_entry     (state_pool_dequeue_entry),
    .state_pool_pushout_valid     (state_pool_pushout_valid),
    .state_pool_pushout_entry     (state_pool_pushout_entry),
    .queue_frames                 (queue_frames),
    .queue_free_entries           (queue_free_entries)
);
