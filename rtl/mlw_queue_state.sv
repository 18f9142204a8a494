// Per-queue list state with the append, dequeue and pushout ports and the entry RAM copies.
module mlw_queue_state
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned NUM_CELLS = 4096,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned QUEUE_INDEX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int unsigned ENTRY_ADDR_W = $clog2(NUM_CELLS)
) (
    input logic clk,
    input logic rst_n,

    // APPEND PORT
    input logic replicator_queue_append_valid,
    input queue_id_t replicator_queue_append_queue,
    input frame_desc_t replicator_queue_append_frame,
    input entry_id_t pool_state_entry,

    // DEQUEUE PORT
    input logic egress_queue_dequeue_valid,
    input queue_id_t egress_queue_dequeue_queue,
    input entry_id_t egress_queue_dequeue_entry,
    output logic queue_egress_response_valid,
    output logic queue_egress_response_done,
    output queue_id_t queue_egress_response_queue,
    output frame_desc_t queue_egress_response_frame,

    // PUSHOUT PORT
    input logic release_state_pushout_ready,
    input logic admission_queue_pushout_valid,
    input queue_id_t admission_queue_pushout_queue,
    output logic queue_admission_response_valid,
    output logic queue_admission_response_done,
    output queue_id_t queue_admission_response_queue,
    output frame_desc_t queue_admission_response_frame,

    // REMOVED COPIES
    output logic state_pool_dequeue_valid,
    output entry_id_t state_pool_dequeue_entry,
    output logic state_pool_pushout_valid,
    output entry_id_t state_pool_pushout_entry,
    output logic state_release_valid,
    output cell_id_t state_release_frame,

    // CONFIGURATION
    input count_t [NUM_QUEUES-1:0] csr_reserve,

    // QUEUE STATE
    output count_t [NUM_QUEUES-1:0] queue_frames,
    output count_t [NUM_QUEUES-1:0] queue_length,
    output entry_desc_t [NUM_QUEUES-1:0] queue_head,
    output logic [NUM_QUEUES-1:0] queue_head_valid
);

  typedef logic [QUEUE_INDEX_W-1:0] queue_index_t;
  typedef logic [ENTRY_ADDR_W-1:0] entry_address_t;

  // Protected-class queues, fixed at elaboration
  function automatic logic [NUM_QUEUES-1:0] protected_queues();
    logic [NUM_QUEUES-1:0] mask;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      mask[queue] = (queue % NUM_CLASSES) == (NUM_CLASSES - 1);
    end
    return mask;
  endfunction

  localparam logic [NUM_QUEUES-1:0] PROTECTED_QUEUES = protected_queues();

  // REQUEST FIELDS
  queue_index_t append_index;
  queue_index_t dequeue_index;
  queue_index_t pushout_index;

  assign append_index  = replicator_queue_append_queue[QUEUE_INDEX_W-1:0];
  assign dequeue_index = egress_queue_dequeue_queue[QUEUE_INDEX_W-1:0];
  assign pushout_index = admission_queue_pushout_queue[QUEUE_INDEX_W-1:0];

  // Queue ids are carried at full width, so a smaller build leaves the top bits unused.
  if (QUEUE_INDEX_W < QUEUE_W) begin : g_narrow_queue
    logic [QUEUE_W-QUEUE_INDEX_W-1:0] request_queue_unused;
    assign request_queue_unused = replicator_queue_append_queue[QUEUE_W-1:QUEUE_INDEX_W]
        ^ egress_queue_dequeue_queue[QUEUE_W-1:QUEUE_INDEX_W]
        ^ admission_queue_pushout_queue[QUEUE_W-1:QUEUE_INDEX_W];
  end

  // ENTRY RAM COPIES
  logic link_write;
  entry_address_t link_write_address;
  entry_desc_t link_write_data;
  logic dequeue_read;
  logic pushout_read;
  entry_desc_t dequeue_read_data;
  entry_desc_t pushout_read_data;

  // HEAD AND SUCCESSOR
  entry_desc_t [NUM_QUEUES-1:0] head_q;
  logic [NUM_QUEUES-1:0] head_valid_q;
  entry_desc_t [NUM_QUEUES-1:0] second_q;  // successor of the head while two or more are queued
  logic dequeue_refresh_valid;
  queue_index_t dequeue_refresh_queue;
  logic pushout_refresh_valid;
  queue_index_t pushout_refresh_queue;

  // PORT DECISIONS
  entry_desc_t dequeue_head;
  entry_desc_t pushout_head;
  entry_desc_t dequeue_second;
  entry_desc_t pushout_second;
  count_t dequeue_frames;
  count_t pushout_frames;
  count_t append_frames;
  logic dequeue_done;
  logic pushout_accept;
  logic pushout_room;
  logic pushout_done;
  logic append_removed;
  logic append_empty;
  entry_desc_t append_desc;

  // PER-QUEUE EVENTS
  entry_id_t [NUM_QUEUES-1:0] queue_tail;
  logic [NUM_QUEUES-1:0] appended;
  logic [NUM_QUEUES-1:0] dequeued;
  logic [NUM_QUEUES-1:0] pushed;
  logic [NUM_QUEUES-1:0] refreshed_by_dequeue;
  logic [NUM_QUEUES-1:0] refreshed_by_pushout;

  // NEXT COUNTS
  count_t append_frames_next;
  count_t append_length_next;
  count_t dequeue_frames_next;
  count_t dequeue_length_next;
  count_t pushout_frames_next;
  count_t pushout_length_next;

  // SUCCESSOR SEEN BY EACH PORT
  // A successor still being refreshed comes from the read data, so a second removal in the next
  // cycle runs from the RAM output into the read address. No queue_head output sees it.
  always_comb begin
    dequeue_second = second_q[dequeue_index];
    if (dequeue_refresh_valid && (dequeue_refresh_queue == dequeue_index)) begin
      dequeue_second = dequeue_read_data;
    end else if (pushout_refresh_valid && (pushout_refresh_queue == dequeue_index)) begin
      dequeue_second = pushout_read_data;
    end
  end

  always_comb begin
    pushout_second = second_q[pushout_index];
    if (dequeue_refresh_valid && (dequeue_refresh_queue == pushout_index)) begin
      pushout_second = dequeue_read_data;
    end else if (pushout_refresh_valid && (pushout_refresh_queue == pushout_index)) begin
      pushout_second = pushout_read_data;
    end
  end

  // HEAD SEEN BY EACH PORT
  assign dequeue_head = queue_head[dequeue_index];
  assign pushout_head = queue_head[pushout_index];

  assign dequeue_frames = queue_frames[dequeue_index];
  assign pushout_frames = queue_frames[pushout_index];
  assign append_frames = queue_frames[append_index];

  // DEQUEUE CHECK
  assign dequeue_done = egress_queue_dequeue_valid && (dequeue_frames != '0)
      && (dequeue_head.entry == egress_queue_dequeue_entry);

  // PUSHOUT CHECK
  // The dequeue port wins a queue that both ports remove from in one cycle.
  assign pushout_accept = admission_queue_pushout_valid && release_state_pushout_ready;
  assign pushout_room = (queue_length[pushout_index] - count_t'(pushout_head.frame.cells))
      >= csr_reserve[pushout_index];
  assign pushout_done = pushout_accept && (pushout_frames != '0)
      && !PROTECTED_QUEUES[pushout_index] && pushout_room
      && !(dequeue_done && (dequeue_index == pushout_index));

  // APPEND AFTER THE REMOVALS
  assign append_removed = (dequeue_done && (dequeue_index == append_index))
      || (pushout_done && (pushout_index == append_index));
  assign append_empty = (append_frames == '0) || ((append_frames == count_t'(1)) && append_removed);
  assign append_desc = '{entry: pool_state_entry, frame: replicator_queue_append_frame};

  // ENTRY RAM ACCESS
  assign link_write = replicator_queue_append_valid && !append_empty;
  assign link_write_address = queue_tail[append_index][ENTRY_ADDR_W-1:0];
  assign link_write_data = append_desc;
  assign dequeue_read = dequeue_done && (dequeue_frames > count_t'(2));
  assign pushout_read = pushout_done && (pushout_frames > count_t'(2));

  mlw_sram_2p #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(entry_desc_t))
  ) u_entry_dequeue (
      .clk          (clk),
      .read_enable  (dequeue_read),
      .read_address (dequeue_second.entry[ENTRY_ADDR_W-1:0]),
      .read_data    (dequeue_read_data),
      .write_enable (link_write),
      .write_address(link_write_address),
      .write_data   (link_write_data)
  );

  mlw_sram_2p #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(entry_desc_t))
  ) u_entry_pushout (
      .clk          (clk),
      .read_enable  (pushout_read),
      .read_address (pushout_second.entry[ENTRY_ADDR_W-1:0]),
      .read_data    (pushout_read_data),
      .write_enable (link_write),
      .write_address(link_write_address),
      .write_data   (link_write_data)
  );

  // REFRESH TRACKING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dequeue_refresh_valid <= 1'b0;
      pushout_refresh_valid <= 1'b0;
    end else begin
      dequeue_refresh_valid <= dequeue_read;
      pushout_refresh_valid <= pushout_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dequeue_refresh_queue <= '0;
    end else if (dequeue_done) begin
      dequeue_refresh_queue <= dequeue_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushout_refresh_queue <= '0;
    end else if (pushout_done) begin
      pushout_refresh_queue <= pushout_index;
    end
  end

  // PER-QUEUE DECODE
  always_comb begin
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      appended[queue] = replicator_queue_append_valid && (append_index == queue_index_t'(queue));
      dequeued[queue] = dequeue_done && (dequeue_index == queue_index_t'(queue));
      pushed[queue]   = pushout_done && (pushout_index == queue_index_t'(queue));
    end
  end

  always_comb begin
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      refreshed_by_dequeue[queue] = dequeue_refresh_valid
          && (dequeue_refresh_queue == queue_index_t'(queue));
      refreshed_by_pushout[queue] = pushout_refresh_valid
          && (pushout_refresh_queue == queue_index_t'(queue));
    end
  end

  // COUNTS PER PORT
  // The append port also takes the removal when both hit its queue.
  always_comb begin
    append_frames_next = append_frames + count_t'(1);
    append_length_next = queue_length[append_index] + count_t'(replicator_queue_append_frame.cells);
    if (dequeue_done && (dequeue_index == append_index)) begin
      append_frames_next = append_frames;
      append_length_next = append_length_next - count_t'(dequeue_head.frame.cells);
    end else if (pushout_done && (pushout_index == append_index)) begin
      append_frames_next = append_frames;
      append_length_next = append_length_next - count_t'(pushout_head.frame.cells);
    end
  end

  assign dequeue_frames_next = dequeue_frames - count_t'(1);
  assign dequeue_length_next = queue_length[dequeue_index] - count_t'(dequeue_head.frame.cells);
  assign pushout_frames_next = pushout_frames - count_t'(1);
  assign pushout_length_next = queue_length[pushout_index] - count_t'(pushout_head.frame.cells);

  // FRAMES AND LENGTH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_frames <= '0;
      queue_length <= '0;
    end else begin
      for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
        if (appended[queue]) begin
          queue_frames[queue] <= append_frames_next;
          queue_length[queue] <= append_length_next;
        end else if (dequeued[queue]) begin
          queue_frames[queue] <= dequeue_frames_next;
          queue_length[queue] <= dequeue_length_next;
        end else if (pushed[queue]) begin
          queue_frames[queue] <= pushout_frames_next;
          queue_length[queue] <= pushout_length_next;
        end
      end
    end
  end

  // TAIL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_tail <= '0;
    end else begin
      for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
        if (appended[queue]) begin
          queue_tail[queue] <= pool_state_entry;
        end
      end
    end
  end

  // HEAD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else begin
      for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
        if (dequeued[queue] && (queue_frames[queue] != count_t'(1))) begin
          head_q[queue] <= dequeue_second;
        end else if (pushed[queue] && (queue_frames[queue] != count_t'(1))) begin
          head_q[queue] <= pushout_second;
        end else if (appended[queue] && append_empty) begin
          head_q[queue] <= append_desc;
        end
      end
    end
  end

  // SUCCESSOR
  // A removal from three or more copies leaves the successor to the refresh in the next cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= '0;
    end else begin
      for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
        if (appended[queue] && !append_empty && (append_frames_next == count_t'(2))) begin
          second_q[queue] <= append_desc;
        end else if (refreshed_by_dequeue[queue]) begin
          second_q[queue] <= dequeue_read_data;
        end else if (refreshed_by_pushout[queue]) begin
          second_q[queue] <= pushout_read_data;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= '0;
    end else begin
      for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
        if (appended[queue]) begin
          head_valid_q[queue] <= 1'b1;
        end else if ((dequeued[queue] || pushed[queue]) && (queue_frames[queue] == count_t'(1))) begin
          head_valid_q[queue] <= 1'b0;
        end
      end
    end
  end

  // HEAD OUTPUT
  assign queue_head = head_q;
  assign queue_head_valid = head_valid_q;

  // REMOVED COPIES
  assign state_pool_dequeue_valid = dequeue_done;
  assign state_pool_dequeue_entry = dequeue_head.entry;
  assign state_pool_pushout_valid = pushout_done;
  assign state_pool_pushout_entry = pushout_head.entry;
  assign state_release_valid = pushout_done;
  assign state_release_frame = pushout_head.frame.frame;

  // RESPONSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_egress_response_valid <= 1'b0;
      queue_egress_response_done <= 1'b0;
      queue_admission_response_valid <= 1'b0;
      queue_admission_response_done <= 1'b0;
    end else begin
      queue_egress_response_valid <= egress_queue_dequeue_valid;
      queue_egress_response_done <= dequeue_done;
      queue_admission_response_valid <= admission_queue_pushout_valid;
      queue_admission_response_done <= pushout_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_egress_response_queue <= '0;
      queue_egress_response_frame <= '0;
    end else if (egress_queue_dequeue_valid) begin
      queue_egress_response_queue <= egress_queue_dequeue_queue;
      queue_egress_response_frame <= dequeue_head.frame;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_admission_response_queue <= '0;
      queue_admission_response_frame <= '0;
    end else if (admission_queue_pushout_valid) begin
      queue_admission_response_queue <= admission_queue_pushout_queue;
      queue_admission_response_frame <= pushout_head.frame;
    end
  end

endmodule
