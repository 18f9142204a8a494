// Bound checker of the queue manager: list contents, entry and frame ownership, release FIFO.
module mlw_queue_manager_checker
  import mlw_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    parameter  int unsigned NUM_CELLS   = 4096,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input logic clk,
    input logic rst_n,

    // APPENDS
    input logic replicator_queue_append_valid,
    input queue_id_t replicator_queue_append_queue,
    input frame_desc_t replicator_queue_append_frame,
    input logic pool_state_available,
    input entry_id_t pool_state_entry,

    // REMOVALS
    input logic egress_queue_dequeue_valid,
    input queue_id_t egress_queue_dequeue_queue,
    input logic queue_egress_response_valid,
    input logic admission_queue_pushout_valid,
    input queue_id_t admission_queue_pushout_queue,
    input logic queue_admission_pushout_ready,
    input logic queue_admission_response_valid,
    input logic queue_admission_response_done,
    input frame_desc_t queue_admission_response_frame,
    input logic state_pool_dequeue_valid,
    input entry_id_t state_pool_dequeue_entry,
    input logic state_pool_pushout_valid,
    input entry_id_t state_pool_pushout_entry,

    // RECORDS AND RELEASES
    input logic ingress_queue_record_valid_s1,
    input cell_id_t ingress_queue_record_frame_s1,
    input frame_record_t ingress_queue_record_s1,
    input logic egress_queue_release_valid,
    input cell_id_t egress_queue_release_frame,
    input logic state_release_valid,
    input cell_id_t state_release_frame,
    input logic release_fifo_push,
    input logic release_fifo_full,
    input logic queue_buffer_chain_valid,
    input chain_t queue_buffer_chain,
    input logic queue_admission_free_valid,
    input frame_record_t queue_admission_free_record,
    input logic queue_admission_pushout_counted,

    // QUEUE STATE
    input count_t [NUM_QUEUES-1:0] queue_frames,
    input count_t [NUM_QUEUES-1:0] queue_length,
    input entry_desc_t [NUM_QUEUES-1:0] queue_head,
    input logic [NUM_QUEUES-1:0] queue_head_valid,
    input count_t queue_free_entries,

    // SUCCESSORS
    input entry_desc_t [NUM_QUEUES-1:0] state_second,
    input logic [NUM_QUEUES-1:0] state_refill_dequeue,
    input logic [NUM_QUEUES-1:0] state_refill_pushout,
    input entry_desc_t state_dequeue_read_data,
    input entry_desc_t state_pushout_read_data
);

  // SHADOW LISTS
  entry_desc_t shadow_list[NUM_QUEUES][$];
  int unsigned shadow_length[NUM_QUEUES];
  int unsigned shadow_copies;

  // OWNERSHIP
  bit entry_taken[NUM_CELLS];
  bit frame_live[NUM_CELLS];
  frame_record_t frame_record[NUM_CELLS];
  int unsigned frame_released[NUM_CELLS];
  int unsigned frame_pushed_out[NUM_CELLS];

  // UNICAST PUSHOUTS AWAITING THEIR FREE
  int unsigned promised_frames[$];

  // HANDSHAKES
  property response_follows(logic request, logic response);
    @(posedge clk) disable iff (!rst_n) request |=> response;
  endproperty

  property response_only_after(logic request, logic response);
    @(posedge clk) disable iff (!rst_n) response |-> $past(
        request
    );
  endproperty

  assert property (response_follows(egress_queue_dequeue_valid, queue_egress_response_valid))
  else $error("dequeue request without a response");
  assert property (response_only_after(egress_queue_dequeue_valid, queue_egress_response_valid))
  else $error("dequeue response without a request");
  assert property (response_follows(admission_queue_pushout_valid, queue_admission_response_valid))
  else $error("pushout request without a response");
  assert property (response_only_after(
      admission_queue_pushout_valid, queue_admission_response_valid
  ))
  else $error("pushout response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) queue_admission_response_done |-> $past(
      queue_admission_pushout_ready
  ))
  else $error("pushout done while the port was not ready");

  // REQUEST RANGE
  assert property (@(posedge clk) disable iff (!rst_n)
      replicator_queue_append_valid |-> (int'(replicator_queue_append_queue) < NUM_QUEUES))
  else $error("append to a queue that does not exist");
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_queue_dequeue_valid |-> (int'(egress_queue_dequeue_queue) < NUM_QUEUES))
  else $error("dequeue from a queue that does not exist");
  assert property (@(posedge clk) disable iff (!rst_n)
      admission_queue_pushout_valid |-> (int'(admission_queue_pushout_queue) < NUM_QUEUES))
  else $error("pushout from a queue that does not exist");

  // ONE REMOVAL PER QUEUE AND CYCLE
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_pool_dequeue_valid && state_pool_pushout_valid)
      |-> (egress_queue_dequeue_queue != admission_queue_pushout_queue))
  else $error("dequeue and pushout both removed the head of queue %0d", egress_queue_dequeue_queue);

  // ENTRY POOL
  assert property (@(posedge clk) disable iff (!rst_n)
      replicator_queue_append_valid |-> pool_state_available)
  else $error("entry pool empty at an append");

  // RELEASE FIFO
  assert property (@(posedge clk) disable iff (!rst_n) !(release_fifo_push && release_fifo_full))
  else $error("release FIFO overflow");

  // FREED FRAME OUTPUTS
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_buffer_chain_valid == queue_admission_free_valid)
  else $error("chain and free record not in the same cycle");

  // QUEUE STATE AGAINST THE SHADOW LISTS
  // Compared before this edge's events are applied, since both describe the same clock edge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_shadow();
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        assert (int'(queue_frames[queue]) == shadow_list[queue].size())
        else
          $error(
              "queue %0d holds %0d copies, frames reads %0d",
              queue,
              shadow_list[queue].size(),
              queue_frames[queue]
          );
        assert (int'(queue_length[queue]) == shadow_length[queue])
        else
          $error(
              "queue %0d holds %0d cells, length reads %0d",
              queue,
              shadow_length[queue],
              queue_length[queue]
          );
        assert (queue_head_valid[queue] == (shadow_list[queue].size() != 0))
        else
          $error(
              "queue %0d holds %0d copies, head valid %b",
              queue,
              shadow_list[queue].size(),
              queue_head_valid[queue]
          );
        if (queue_head_valid[queue]) begin
          assert (shadow_list[queue].size() != 0 && queue_head[queue] == shadow_list[queue][0])
          else $error("queue %0d head does not match its list", queue);
        end
        if (shadow_list[queue].size() >= 2) begin
          assert (state_refill_dequeue[queue] ? state_dequeue_read_data == shadow_list[queue][1] :
                  state_refill_pushout[queue] ? state_pushout_read_data == shadow_list[queue][1] :
                  state_second[queue] == shadow_list[queue][1])
          else $error("queue %0d successor of the head does not match its list", queue);
        end
      end
      assert (int'(queue_free_entries) == NUM_CELLS - shadow_copies)
      else $error("free entries %0d, expected %0d", queue_free_entries, NUM_CELLS - shadow_copies);

      // removals, then the append
      if (state_pool_dequeue_valid) begin
        remove_head(int'(egress_queue_dequeue_queue), state_pool_dequeue_entry);
      end
      if (state_pool_pushout_valid) begin
        remove_head(int'(admission_queue_pushout_queue), state_pool_pushout_entry);
      end
      if (replicator_queue_append_valid) begin
        append_copy(int'(replicator_queue_append_queue), pool_state_entry,
                    replicator_queue_append_frame);
      end

      // frame records and releases
      if (queue_buffer_chain_valid) begin
        free_frame(int'(queue_buffer_chain.head));
      end
      if (egress_queue_release_valid) begin
        release_copy(int'(egress_queue_release_frame));
      end
      if (state_release_valid) begin
        release_copy(int'(state_release_frame));
        frame_pushed_out[int'(state_release_frame)]++;
      end
      if (queue_admission_response_valid && queue_admission_response_done
          && !queue_admission_response_frame.multicast) begin
        promised_frames.push_back(int'(queue_admission_response_frame.frame));
      end
      if (ingress_queue_record_valid_s1) begin
        record_frame(int'(ingress_queue_record_frame_s1), ingress_queue_record_s1);
      end
    end
  end

  function automatic void clear_shadow();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      shadow_list[queue].delete();
      shadow_length[queue] = 0;
    end
    shadow_copies = 0;
    for (int entry = 0; entry < NUM_CELLS; entry++) begin
      entry_taken[entry] = 1'b0;
      frame_live[entry] = 1'b0;
      frame_released[entry] = 0;
      frame_pushed_out[entry] = 0;
    end
    promised_frames.delete();
  endfunction

  task automatic remove_head(int queue, entry_id_t entry);
    assert (shadow_list[queue].size() != 0)
    else begin
      $error("removal from empty queue %0d", queue);
      return;
    end
    assert (shadow_list[queue][0].entry == entry)
    else
      $error(
          "queue %0d removed entry %0d, its head is %0d", queue, entry, shadow_list[queue][0].entry
      );
    assert (entry_taken[int'(entry)])
    else $error("entry %0d freed twice", entry);
    entry_taken[int'(entry)] = 1'b0;
    shadow_length[queue] -= int'(shadow_list[queue][0].frame.cells);
    shadow_copies--;
    void'(shadow_list[queue].pop_front());
  endtask

  task automatic append_copy(int queue, entry_id_t entry, frame_desc_t frame);
    assert (queue < NUM_QUEUES)
    else begin
      $error("append to queue %0d, which does not exist", queue);
      return;
    end
    assert (int'(entry) < NUM_CELLS && !entry_taken[int'(entry)])
    else $error("entry %0d allocated twice", entry);
    entry_taken[int'(entry)] = 1'b1;
    shadow_list[queue].push_back('{entry: entry, frame: frame});
    shadow_length[queue] += int'(frame.cells);
    shadow_copies++;
  endtask

  task automatic record_frame(int frame, frame_record_t record);
    assert (!frame_live[frame])
    else $error("frame %0d recorded while still in use", frame);
    frame_live[frame] = 1'b1;
    frame_record[frame] = record;
    frame_released[frame] = 0;
    frame_pushed_out[frame] = 0;
  endtask

  task automatic release_copy(int frame);
    assert (frame_live[frame] && frame_released[frame] < int'(frame_record[frame].planned))
    else $error("frame %0d released more often than planned", frame);
    frame_released[frame]++;
  endtask

  task automatic free_frame(int frame);
    assert (frame_live[frame])
    else $error("frame %0d freed twice or never recorded", frame);
    assert (frame_released[frame] == int'(frame_record[frame].planned))
    else
      $error(
          "frame %0d freed after %0d of %0d releases",
          frame,
          frame_released[frame],
          frame_record[frame].planned
      );
    assert (queue_buffer_chain.tail == frame_record[frame].tail
            && queue_buffer_chain.cells == frame_record[frame].cells
            && queue_admission_free_record == frame_record[frame])
    else $error("frame %0d freed with a chain or record that differs from its record", frame);
    check_mark(frame);
    frame_live[frame] = 1'b0;
  endtask

  // A marked free came through the pushout port, an unmarked one through the egress. The pushout
  // engine retires its oldest promise on a marked unicast free, so that free must be the oldest
  // unicast pushout whose cells are still out.
  task automatic check_mark(int frame);
    int unsigned sent;
    sent = frame_released[frame] - frame_pushed_out[frame];
    assert (queue_admission_pushout_counted ? frame_pushed_out[frame] != 0 : sent != 0)
    else
      $error(
          "frame %0d freed with mark %b after %0d pushed-out and %0d sent copies",
          frame,
          queue_admission_pushout_counted,
          frame_pushed_out[frame],
          sent
      );
    if (frame_record[frame].planned == copies_t'(1) && queue_admission_pushout_counted) begin
      assert (promised_frames.size() != 0 && promised_frames[0] == frame)
      else $error("marked free of unicast frame %0d is not the oldest unicast pushout", frame);
      if (promised_frames.size() != 0) void'(promised_frames.pop_front());
    end
  endtask

endmodule

bind mlw_queue_manager mlw_queue_manager_checker #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CLASSES(NUM_CLASSES),
    .NUM_CELLS  (NUM_CELLS)
) u_queue_manager_checker (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .replicator_queue_append_valid (replicator_queue_append_valid),
    .replicator_queue_append_queue (replicator_queue_append_queue),
    .replicator_queue_append_frame (replicator_queue_append_frame),
    .pool_state_available          (pool_state_available),
    .pool_state_entry              (pool_state_entry),
    .egress_queue_dequeue_valid    (egress_queue_dequeue_valid),
    .egress_queue_dequeue_queue    (egress_queue_dequeue_queue),
    .queue_egress_response_valid   (queue_egress_response_valid),
    .admission_queue_pushout_valid (admission_queue_pushout_valid),
    .admission_queue_pushout_queue (admission_queue_pushout_queue),
    .queue_admission_pushout_ready (queue_admission_pushout_ready),
    .queue_admission_response_valid(queue_admission_response_valid),
    .queue_admission_response_done (queue_admission_response_done),
    .queue_admission_response_frame(queue_admission_response_frame),
    .state_pool_dequeue_valid      (state_pool_dequeue_valid),
    .state_pool_dequeue_entry      (state_pool_dequeue_entry),
    .state_pool_pushout_valid      (state_pool_pushout_valid),
    .state_pool_pushout_entry      (state_pool_pushout_entry),
    .ingress_queue_record_valid_s1 (ingress_queue_record_valid_s1),
    .ingress_queue_record_frame_s1 (ingress_queue_record_frame_s1),
    .ingress_queue_record_s1       (ingress_queue_record_s1),
    .egress_queue_release_valid    (egress_queue_release_valid),
    .egress_queue_release_frame    (egress_queue_release_frame),
    .state_release_valid           (state_release_valid),
    .state_release_frame           (state_release_frame),
    .release_fifo_push             (state_release_valid),
    .release_fifo_full             (u_release_pipeline.pushout_full),
    .queue_buffer_chain_valid      (queue_buffer_chain_valid),
    .queue_buffer_chain            (queue_buffer_chain),
    .queue_admission_free_valid    (queue_admission_free_valid),
    .queue_admission_free_record   (queue_admission_free_record),
    .queue_admission_pushout_counted  (queue_admission_pushout_counted),
    .queue_frames                  (queue_frames),
    .queue_length                  (queue_length),
    .queue_head                    (queue_head),
    .queue_head_valid              (queue_head_valid),
    .queue_free_entries            (queue_free_entries),
    .state_second                  (u_queue_state.second_q),
    .state_refill_dequeue          (u_queue_state.refreshed_by_dequeue),
    .state_refill_pushout          (u_queue_state.refreshed_by_pushout),
    .state_dequeue_read_data       (u_queue_state.dequeue_read_data),
    .state_pushout_read_data       (u_queue_state.pushout_read_data)
);
