// Pushout requests on Max while the pools are short, and the cells promised by them.
module mlw_pushout_engine
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 128,
    parameter int unsigned HEADROOM_CELLS = 32,
    parameter int unsigned HEADROOM_ENTRIES = 32,
    parameter int unsigned PROMISE_DEPTH = 16,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned PROMISE_COUNT_W = $clog2(PROMISE_DEPTH + 1),
    localparam int unsigned PROMISE_INDEX_W = $clog2(PROMISE_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // POOLS AND VICTIM
    input logic pushout_enable,
    input count_t shared_free_cells,
    input count_t shared_entries,
    input logic [INDEX_W-1:0] max_queue,
    input logic max_key_positive,
    input entry_desc_t [NUM_QUEUES-1:0] queue_head,
    input logic [NUM_QUEUES-1:0] queue_head_valid,

    // REQUEST AND RESPONSE
    input logic pushout_ready,
    output logic pushout_valid,
    output logic [INDEX_W-1:0] pushout_queue,
    input logic response_valid,
    input logic response_done,
    input frame_desc_t response_frame,

    // PUSHOUT RELEASES COUNTED BY THE RELEASE PIPELINE
    input logic pushout_counted,

    output count_t promised_cells,
    output logic   pushout_issue
);

  typedef logic [PROMISE_INDEX_W-1:0] promise_index_t;

  logic request_valid_q;
  logic [INDEX_W-1:0] request_queue_q;
  count_t promised_view;
  logic cells_short;
  logic entries_short;
  logic promise_room;
  logic want;

  // ISSUE
  frame_desc_t issue_frame;
  logic issue_multicast;
  logic [PROMISE_DEPTH-1:0] same_frame;
  logic takeover;
  frame_cells_t estimate;

  // REQUEST AWAITING ITS RESPONSE
  logic awaiting_q;
  frame_cells_t estimate_q;
  logic awaiting_multicast_q;
  cell_id_t awaiting_frame_q;
  logic [PROMISE_DEPTH-1:0] takeover_q;  // older promises of the same frame
  logic response_own;

  // PROMISE FIFO
  logic [PROMISE_DEPTH-1:0] promise_valid_q;
  cell_id_t [PROMISE_DEPTH-1:0] promise_frame_q;
  frame_cells_t [PROMISE_DEPTH-1:0] promise_cells_q;
  promise_index_t promise_read_q;
  promise_index_t promise_write_q;
  logic [PROMISE_COUNT_W-1:0] promise_count;
  logic promise_push;
  logic promise_pop;
  logic [PROMISE_DEPTH-1:0] pop_slot;
  frame_cells_t promise_head;
  logic [PROMISE_DEPTH-1:0] taken_slots;
  frame_cells_t taken_cells;

  function automatic promise_index_t next_index(promise_index_t index);
    if (index == promise_index_t'(PROMISE_DEPTH - 1)) begin
      return '0;
    end
    return index + 1'b1;
  endfunction

  assign pushout_valid = request_valid_q && pushout_enable;
  assign pushout_queue = request_queue_q;
  assign pushout_issue = pushout_valid && pushout_ready;

  // ESTIMATE AT ISSUE
  // The queue manager shows a refreshed head in the cycle after a removal, so a valid head is the
  // frame the pushout port will remove. A head that is not valid belongs to an emptied queue, whose
  // pushout is cancelled, and a full frame is assumed until the response withdraws it.
  assign issue_frame = queue_head[request_queue_q].frame;
  assign issue_multicast = queue_head_valid[request_queue_q] && issue_frame.multicast;

  // Every multicast copy may be the last one left, so it promises its frame's cells like a unicast
  // copy. Pushout releases are counted in order, so while an older pushout of the same frame is
  // still uncounted, only the newest one can free the frame. The new request promises nothing at
  // issue and takes the older promise over when it is done, so a frame is never promised twice.
  always_comb begin
    for (int unsigned slot = 0; slot < PROMISE_DEPTH; slot++) begin
      same_frame[slot] = promise_valid_q[slot] && !pop_slot[slot]
          && (promise_frame_q[slot] == issue_frame.frame);
    end
    if (awaiting_q && response_done && awaiting_multicast_q
        && (awaiting_frame_q == issue_frame.frame)) begin
      same_frame[promise_write_q] = 1'b1;
    end
  end

  assign takeover = issue_multicast && (same_frame != '0);

  always_comb begin
    if (!queue_head_valid[request_queue_q]) begin
      estimate = frame_cells_t'(MAX_FRAME_CELLS);
    end else if (takeover) begin
      estimate = '0;
    end else begin
      estimate = issue_frame.cells;
    end
  end

  // TRIGGER
  assign promised_view = promised_cells + (pushout_issue ? count_t'(estimate) : '0);
  assign cells_short = ({1'b0, shared_free_cells} + {1'b0, promised_view}) <=
      (COUNT_W + 1)'(HEADROOM_CELLS);
  assign entries_short = ({1'b0, shared_entries} + (COUNT_W + 1)'(pushout_issue)) <=
      (COUNT_W + 1)'(HEADROOM_ENTRIES);
  assign promise_room = (PROMISE_COUNT_W + 1)'(promise_count) + (PROMISE_COUNT_W + 1)'(2) <=
      (PROMISE_COUNT_W + 1)'(PROMISE_DEPTH);
  assign want = pushout_enable && max_key_positive && (cells_short || entries_short) && promise_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      request_queue_q <= '0;
    end else begin
      request_valid_q <= want;
      request_queue_q <= max_queue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_q <= 1'b0;
    end else begin
      awaiting_q <= pushout_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_q <= '0;
      awaiting_multicast_q <= 1'b0;
      awaiting_frame_q <= '0;
      takeover_q <= '0;
    end else if (pushout_issue) begin
      estimate_q <= estimate;
      awaiting_multicast_q <= issue_multicast;
      awaiting_frame_q <= issue_frame.frame;
      takeover_q <= issue_multicast ? same_frame : '0;
    end
  end

  // PROMISES IN FLIGHT
  // Every done pushout waits in the FIFO until the release pipeline has counted its release. The
  // cells are then in free from the next cycle, or the copy was not the last and the promise is
  // withdrawn. Both retire the oldest promise.
  assign response_own = response_valid && awaiting_q;
  assign promise_push = response_own && response_done;
  assign promise_pop  = pushout_counted && (promise_count != '0);
  assign promise_head = promise_cells_q[promise_read_q];

  always_comb begin
    for (int unsigned slot = 0; slot < PROMISE_DEPTH; slot++) begin
      pop_slot[slot] = promise_pop && (promise_read_q == promise_index_t'(slot));
    end
  end

  assign taken_slots = (promise_push ? takeover_q : '0) & promise_valid_q & ~pop_slot;

  // At most one live promise of a frame holds cells, so the taken cells need no adder.
  always_comb begin
    taken_cells = '0;
    for (int unsigned slot = 0; slot < PROMISE_DEPTH; slot++) begin
      taken_cells = taken_cells | (taken_slots[slot] ? promise_cells_q[slot] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promise_read_q  <= '0;
      promise_write_q <= '0;
      promise_count   <= '0;
    end else if (promise_push || promise_pop) begin
      if (promise_push) begin
        promise_write_q <= next_index(promise_write_q);
      end
      if (promise_pop) begin
        promise_read_q <= next_index(promise_read_q);
      end
      promise_count <= promise_count + PROMISE_COUNT_W'(promise_push)
          - PROMISE_COUNT_W'(promise_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promise_valid_q <= '0;
      promise_frame_q <= '0;
      promise_cells_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < PROMISE_DEPTH; slot++) begin
        if (promise_push && (promise_write_q == promise_index_t'(slot))) begin
          promise_valid_q[slot] <= 1'b1;
          promise_frame_q[slot] <= response_frame.frame;
          promise_cells_q[slot] <= response_frame.cells;
        end else if (pop_slot[slot]) begin
          promise_valid_q[slot] <= 1'b0;
        end else if (taken_slots[slot]) begin
          promise_cells_q[slot] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promised_cells <= '0;
    end else if (pushout_issue || response_valid || promise_pop) begin
      promised_cells <= promised_cells
          + (pushout_issue ? count_t'(estimate) : '0)
          - (response_own ? count_t'(estimate_q) : '0)
          + (promise_push ? count_t'(response_frame.cells) : '0)
          - count_t'(taken_cells)
          - (promise_pop ? count_t'(promise_head) : '0);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_signals;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_signals = ^{response_frame.bytes, response_frame.multicast, issue_frame.bytes};

endmodule
