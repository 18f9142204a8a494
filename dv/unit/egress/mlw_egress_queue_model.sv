// Behavioral queue manager: frame-copy lists, dequeue port and random pushouts.
module mlw_egress_queue_model
  import mlw_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned NUM_ENTRIES = 4096
) (
    input logic clk,
    input logic rst_n,
    input int   pushout_percent,
    input int   bubble_percent,
    input int   cancel_percent,

    // CHOICE BEING MADE, SEEN FROM OUTSIDE THE DUT
    input logic choice_valid,
    input queue_id_t choice_queue,

    // APPEND
    input logic append_valid,
    input queue_id_t append_queue,
    input frame_desc_t append_frame,

    // DEQUEUE
    input logic dequeue_valid,
    input queue_id_t dequeue_queue,
    input entry_id_t dequeue_entry,
    output logic response_valid,
    output logic response_done,
    output queue_id_t response_queue,
    output frame_desc_t response_frame,

    // PUSHOUT
    output logic pushout_valid,
    output queue_id_t pushout_queue,
    output frame_desc_t pushout_frame,

    // QUEUE STATE
    output count_t [NUM_QUEUES-1:0] queue_frames,
    output entry_desc_t [NUM_QUEUES-1:0] queue_head,
    output logic [NUM_QUEUES-1:0] queue_head_valid
);

  entry_desc_t lists[NUM_QUEUES][$];
  int unsigned free_entries[$];
  int errors = 0;
  string first_error = "";

  function automatic void model_error(string message);
    if (errors == 0) begin
      first_error = message;
    end
    errors++;
    $display("[%0t] queue model: %s", $time, message);
  endfunction

  function automatic entry_desc_t junk_head();
    return entry_desc_t'({$urandom, $urandom});
  endfunction

  function automatic void clear_lists();
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      lists[q].delete();
    end
    free_entries.delete();
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      free_entries.push_back(e);
    end
  endfunction

  initial begin
    clear_lists();
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_lists();
      response_valid <= 1'b0;
      response_done <= 1'b0;
      response_queue <= '0;
      response_frame <= '0;
      pushout_valid <= 1'b0;
      pushout_queue <= '0;
      pushout_frame <= '0;
      queue_frames <= '0;
      queue_head_valid <= '0;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        queue_head[q] <= junk_head();
      end
    end else begin
      logic [NUM_QUEUES-1:0] removed;
      int dequeued;
      int cancel_draw;
      int pushout_draw;
      removed  = '0;
      dequeued = -1;

      // DEQUEUE
      response_valid <= dequeue_valid;
      response_queue <= dequeue_queue;
      response_done  <= 1'b0;
      response_frame <= junk_head().frame;
      if (dequeue_valid) begin
        if (int'(dequeue_queue) >= NUM_QUEUES) begin
          model_error($sformatf("dequeue of queue %0d that does not exist", dequeue_queue));
        end else if (lists[dequeue_queue].size() != 0
                     && lists[dequeue_queue][0].entry == dequeue_entry) begin
          entry_desc_t head;
          head = lists[dequeue_queue].pop_front();
          free_entries.push_back(int'(head.entry));
          response_done  <= 1'b1;
          response_frame <= head.frame;
          dequeued = int'(dequeue_queue);
          removed[dequeue_queue] = 1'b1;
        end
      end

      // PUSHOUT
      // A pushout aimed at the queue a port is choosing in this cycle makes its request stale,
      // so the dequeue that follows is cancelled.
      pushout_valid <= 1'b0;
      cancel_draw  = $urandom_range(99);
      pushout_draw = $urandom_range(99);
      if (choice_valid && (choice_queue % NUM_CLASSES) != NUM_CLASSES - 1
          && lists[choice_queue].size() != 0 && int'(choice_queue) != dequeued
          && cancel_draw < cancel_percent) begin
        entry_desc_t head;
        head = lists[choice_queue].pop_front();
        free_entries.push_back(int'(head.entry));
        pushout_valid <= 1'b1;
        pushout_queue <= choice_queue;
        pushout_frame <= head.frame;
        removed[choice_queue] = 1'b1;
      end else if (pushout_draw < pushout_percent) begin
        int unsigned start;
        start = $urandom_range(NUM_QUEUES - 1);
        for (int unsigned offset = 0; offset < NUM_QUEUES; offset++) begin
          int unsigned q;
          q = (start + offset) % NUM_QUEUES;
          if ((q % NUM_CLASSES) != NUM_CLASSES - 1 && lists[q].size() != 0 && int'(q) != dequeued) begin
            entry_desc_t head;
            head = lists[q].pop_front();
            free_entries.push_back(int'(head.entry));
            pushout_valid <= 1'b1;
            pushout_queue <= queue_id_t'(q);
            pushout_frame <= head.frame;
            removed[q] = 1'b1;
            break;
          end
        end
      end

      // APPEND
      if (append_valid) begin
        if (free_entries.size() == 0) begin
          model_error("append with no free entry");
        end else begin
          int unsigned pick;
          entry_desc_t item;
          pick = $urandom_range(free_entries.size() - 1);
          item.entry = entry_id_t'(free_entries[pick]);
          item.frame = append_frame;
          free_entries.delete(pick);
          lists[append_queue].push_back(item);
        end
      end

      // REGISTERED QUEUE STATE
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        queue_frames[q] <= count_t'(lists[q].size());
        queue_head[q] <= (lists[q].size() != 0) ? lists[q][0] : junk_head();
        queue_head_valid[q] <= (lists[q].size() != 0) && !(removed[q] && $urandom_range(
            99
        ) < bubble_percent);
      end
    end
  end

endmodule
