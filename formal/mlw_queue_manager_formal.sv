// Formal harness of the queue manager, playing the replicator, the egress and the pushout engine.
module mlw_queue_manager_formal
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned NUM_CLASSES = 2,
    parameter int unsigned NUM_CELLS = 32,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned QUEUE_INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned ENTRY_ADDR_W = $clog2(NUM_CELLS)
) (
    input logic clk,

    input logic append_valid,
    input logic [QUEUE_INDEX_W-1:0] append_queue,
    input frame_desc_t append_frame,
    input logic dequeue_valid,
    input logic [QUEUE_INDEX_W-1:0] dequeue_queue,
    input logic [ENTRY_ADDR_W-1:0] dequeue_entry,
    input logic pushout_valid,
    input logic [QUEUE_INDEX_W-1:0] pushout_queue,
    input logic chain_pause,
    input count_t [NUM_QUEUES-1:0] reserve
);

  // RESET IN THE FIRST CYCLE
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // QUEUE MANAGER
  logic queue_egress_response_valid;
  logic queue_egress_response_done;
  queue_id_t queue_egress_response_queue;
  frame_desc_t queue_egress_response_frame;
  logic queue_admission_pushout_ready;
  logic queue_admission_response_valid;
  logic queue_admission_response_done;
  queue_id_t queue_admission_response_queue;
  frame_desc_t queue_admission_response_frame;
  logic queue_buffer_chain_valid;
  chain_t queue_buffer_chain;
  logic queue_admission_free_valid;
  frame_record_t queue_admission_free_record;
  logic queue_admission_pushout_counted;
  count_t [NUM_QUEUES-1:0] queue_frames;
  count_t [NUM_QUEUES-1:0] queue_length;
  entry_desc_t [NUM_QUEUES-1:0] queue_head;
  logic [NUM_QUEUES-1:0] queue_head_valid;
  count_t queue_free_entries;

  logic append_now;
  logic dequeue_now;
  logic pushout_now;

  assign append_now  = rst_n && append_valid;
  assign dequeue_now = rst_n && dequeue_valid;
  assign pushout_now = rst_n && pushout_valid;

  mlw_queue_manager #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_CELLS  (NUM_CELLS)
  ) u_queue_manager (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .replicator_queue_append_valid (append_now),
      .replicator_queue_append_queue (queue_id_t'(append_queue)),
      .replicator_queue_append_frame (append_frame),
      .egress_queue_dequeue_valid    (dequeue_now),
      .egress_queue_dequeue_queue    (queue_id_t'(dequeue_queue)),
      .egress_queue_dequeue_entry    (entry_id_t'(dequeue_entry)),
      .queue_egress_response_valid   (queue_egress_response_valid),
      .queue_egress_response_done    (queue_egress_response_done),
      .queue_egress_response_queue   (queue_egress_response_queue),
      .queue_egress_response_frame   (queue_egress_response_frame),
      .queue_admission_pushout_ready (queue_admission_pushout_ready),
      .admission_queue_pushout_valid (pushout_now),
      .admission_queue_pushout_queue (queue_id_t'(pushout_queue)),
      .queue_admission_response_valid(queue_admission_response_valid),
      .queue_admission_response_done (queue_admission_response_done),
      .queue_admission_response_queue(queue_admission_response_queue),
      .queue_admission_response_frame(queue_admission_response_frame),
      .ingress_queue_record_valid_s1 (1'b0),
      .ingress_queue_record_frame_s1 ('0),
      .ingress_queue_record_s1       ('0),
      .egress_queue_release_valid    (1'b0),
      .egress_queue_release_frame    ('0),
      .queue_buffer_chain_valid      (queue_buffer_chain_valid),
      .queue_buffer_chain            (queue_buffer_chain),
      .buffer_queue_chain_pause      (chain_pause),
      .queue_admission_free_valid    (queue_admission_free_valid),
      .queue_admission_free_record   (queue_admission_free_record),
      .queue_admission_pushout_counted  (queue_admission_pushout_counted),
      .csr_reserve                   (reserve),
      .queue_frames                  (queue_frames),
      .queue_length                  (queue_length),
      .queue_head                    (queue_head),
      .queue_head_valid              (queue_head_valid),
      .queue_free_entries            (queue_free_entries)
  );

  // ENVIRONMENT RULES
  // The replicator appends only with an entry promised, so never into an empty pool.
  always_comb begin
    if (rst_n) begin
      if (append_valid) begin
        m_entry_available : assume (queue_free_entries != '0);
        m_frame_size :
        assume (append_frame.cells != '0 && 32'(append_frame.cells) <= MAX_FRAME_CELLS);
      end
    end
  end

  // SHADOW OF THE ENTRIES
  logic [NUM_CELLS-1:0] in_queue;
  logic [NUM_CELLS-1:0][QUEUE_INDEX_W-1:0] entry_queue;
  count_t [NUM_QUEUES-1:0] shadow_frames;
  count_t queued_count;

  logic [ENTRY_ADDR_W-1:0] new_entry;
  logic dequeue_done;
  logic pushout_done;
  logic [ENTRY_ADDR_W-1:0] dequeue_removed;
  logic [ENTRY_ADDR_W-1:0] pushout_removed;

  assign new_entry = u_queue_manager.pool_state_entry[ENTRY_ADDR_W-1:0];
  assign dequeue_done = u_queue_manager.state_pool_dequeue_valid;
  assign pushout_done = u_queue_manager.state_pool_pushout_valid;
  assign dequeue_removed = u_queue_manager.state_pool_dequeue_entry[ENTRY_ADDR_W-1:0];
  assign pushout_removed = u_queue_manager.state_pool_pushout_entry[ENTRY_ADDR_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_queue <= '0;
      shadow_frames <= '0;
      queued_count <= '0;
    end else begin
      logic   [ NUM_CELLS-1:0] in_queue_next;
      count_t [NUM_QUEUES-1:0] frames_next;

      in_queue_next = in_queue;
      frames_next   = shadow_frames;
      if (dequeue_done) begin
        in_queue_next[dequeue_removed] = 1'b0;
        frames_next[dequeue_queue] = frames_next[dequeue_queue] - 1'b1;
      end
      if (pushout_done) begin
        in_queue_next[pushout_removed] = 1'b0;
        frames_next[pushout_queue] = frames_next[pushout_queue] - 1'b1;
      end
      if (append_now) begin
        in_queue_next[new_entry]  = 1'b1;
        frames_next[append_queue] = frames_next[append_queue] + 1'b1;
        entry_queue[new_entry] <= append_queue;
      end
      in_queue <= in_queue_next;
      shadow_frames <= frames_next;
      queued_count <= queued_count + count_t'(append_now) - count_t'(dequeue_done) -
          count_t'(pushout_done);
    end
  end

  // EXCLUSIVE ENTRIES
  always_comb begin
    if (rst_n) begin
      if (append_valid) begin
        a_entry_in_range : assert (32'(u_queue_manager.pool_state_entry) < NUM_CELLS);
        a_entry_not_queued : assert (!in_queue[new_entry]);
      end
      if (dequeue_done) begin
        a_dequeue_queued :
        assert (in_queue[dequeue_removed] && entry_queue[dequeue_removed] == dequeue_queue);
      end
      if (pushout_done) begin
        a_pushout_queued :
        assert (in_queue[pushout_removed] && entry_queue[pushout_removed] == pushout_queue);
      end
      if (dequeue_done && pushout_done) begin
        a_two_entries : assert (dequeue_removed != pushout_removed);
      end
      a_entry_conservation :
      assert (count_t'(queue_free_entries + queued_count) == count_t'(NUM_CELLS));
    end
  end

  // NO REMOVAL FROM AN EMPTY QUEUE
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    always_comb begin
      if (rst_n) begin
        a_frames_match : assert (queue_frames[queue] == shadow_frames[queue]);
        a_head_valid : assert (queue_head_valid[queue] == (shadow_frames[queue] != '0));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (dequeue_done) begin
        a_dequeue_not_empty : assert (shadow_frames[dequeue_queue] != '0);
      end
      if (pushout_done) begin
        a_pushout_not_empty : assert (shadow_frames[pushout_queue] != '0);
        a_pushout_not_protected : assert (32'(pushout_queue) % NUM_CLASSES != NUM_CLASSES - 1);
      end
    end
  end

  // DEPTH REACHED
  logic pushout_done_previous;
  logic [QUEUE_INDEX_W-1:0] pushout_queue_previous;

  always_ff @(posedge clk) begin
    pushout_done_previous  <= rst_n && pushout_done;
    pushout_queue_previous <= pushout_queue;
  end

  always_comb begin
    if (rst_n) begin
      c_both_ports : cover (dequeue_done && pushout_done);
      c_pushout_back_to_back :
      cover (pushout_done && pushout_done_previous && pushout_queue == pushout_queue_previous);
      c_append_to_emptied :
      cover (append_now && dequeue_done && append_queue == dequeue_queue &&
          shadow_frames[dequeue_queue] == count_t'(1));
    end
  end

endmodule
