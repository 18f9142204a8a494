// Pushout requests on Max while the pools are short, and the cells promised by them.
module mlw_pushout_engine
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 128,
    parameter int unsigned HEADROOM_CELLS = 32,
    parameter int unsigned HEADROOM_ENTRIES = 32,
    parameter int unsigned PROMISE_DEPTH = 16,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned PROMISE_COUNT_W = $clog2(PROMISE_DEPTH + 1)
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

    // FREED FRAMES
    input logic free_valid,
    input frame_record_t free_record,
    input logic free_pushout,

    output count_t promised_cells,
    output logic   pushout_issue
);

  localparam int unsigned RECENT_FRAMES = 4;  // multicast frames of the last pushouts
  localparam int unsigned HOLD_CYCLES = 3;  // issue to the freed cells in shared free, less one
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES + 1);

  logic request_valid_q;
  logic [INDEX_W-1:0] request_queue_q;
  frame_desc_t issue_frame;
  frame_cells_t estimate;
  frame_cells_t estimate_q;
  logic awaiting_q;
  count_t promised_view;
  logic cells_short;
  logic entries_short;
  logic promise_room;
  logic want;

  logic issue_multicast;
  logic likely_last;
  logic [RECENT_FRAMES-1:0] recent_valid_q;
  cell_id_t [RECENT_FRAMES-1:0] recent_frame_q;
  count_t hold_cells_q;
  logic [HOLD_W-1:0] hold_left_q;
  count_t hold_view;

  logic response_unicast;
  frame_cells_t response_cells;
  logic free_promised;
  logic promise_push;
  logic promise_pop;
  frame_cells_t promise_head;
  logic promise_empty;
  logic promise_full;
  logic [PROMISE_COUNT_W-1:0] promise_count;

  assign pushout_valid = request_valid_q && pushout_enable;
  assign pushout_queue = request_queue_q;
  assign pushout_issue = pushout_valid && pushout_ready;

  // ESTIMATE AT ISSUE
  // The queue manager shows a refreshed head in the cycle after a removal, so a valid head is the
  // frame the pushout port will remove. A head that is not valid belongs to an emptied queue, whose
  // pushout is cancelled, and a full frame is assumed until the response withdraws it.
  assign issue_frame   = queue_head[request_queue_q].frame;

  always_comb begin
    if (!queue_head_valid[request_queue_q]) begin
      estimate = frame_cells_t'(MAX_FRAME_CELLS);
    end else if (issue_frame.multicast) begin
      estimate = '0;
    end else begin
      estimate = issue_frame.cells;
    end
  end

  // LIKELY LAST COPIES
  // A multicast copy promises nothing, and its free reaches shared free a few cycles after the
  // pushout, so one pushout per cycle would push out further copies blind. A copy whose frame lost
  // another copy to one of the last few pushouts is taken as the last reference, and its cells are
  // held against the trigger until they can show in shared free. A wrong guess, on a frame with
  // three or more copies, only delays the next pushout by those cycles.
  assign issue_multicast = pushout_issue && queue_head_valid[request_queue_q]
      && issue_frame.multicast;

  always_comb begin
    likely_last = 1'b0;
    for (int unsigned slot = 0; slot < RECENT_FRAMES; slot++) begin
      if (recent_valid_q[slot] && (recent_frame_q[slot] == issue_frame.frame)) begin
        likely_last = issue_multicast;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid_q <= '0;
      recent_frame_q <= '0;
    end else if (issue_multicast) begin
      recent_valid_q <= {recent_valid_q[RECENT_FRAMES-2:0], 1'b1};
      recent_frame_q <= {recent_frame_q[RECENT_FRAMES-2:0], issue_frame.frame};
    end
  end

  assign hold_view = ((hold_left_q != '0) ? hold_cells_q : '0)
      + (likely_last ? count_t'(issue_frame.cells) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_left_q  <= '0;
      hold_cells_q <= '0;
    end else if (likely_last) begin
      hold_left_q  <= HOLD_W'(HOLD_CYCLES);
      hold_cells_q <= hold_view;
    end else if (hold_left_q != '0) begin
      hold_left_q <= hold_left_q - 1'b1;
    end
  end

  // TRIGGER
  assign promised_view = promised_cells + hold_view + (pushout_issue ? count_t'(estimate) : '0);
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
      estimate_q <= '0;
    end else begin
      awaiting_q <= pushout_issue;
      if (pushout_issue) begin
        estimate_q <= estimate;
      end
    end
  end

  // PROMISES IN FLIGHT
  // A unicast pushout is freed at least two cycles after its response, and pushout releases
  // leave the release pipeline in order, so the marked free of a unicast frame always retires
  // the oldest promise.
  assign response_unicast = response_valid && response_done && !response_frame.multicast;
  assign response_cells = response_unicast ? response_frame.cells : '0;
  assign free_promised = free_valid && free_pushout && (free_record.planned == copies_t'(1));
  assign promise_push = response_unicast;
  assign promise_pop = free_promised && !promise_empty;

  mlw_fifo #(
      .WIDTH(FRAME_CELLS_W),
      .DEPTH(PROMISE_DEPTH)
  ) u_promise_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (promise_push),
      .push_data(response_frame.cells),
      .pop      (promise_pop),
      .pop_data (promise_head),
      .empty    (promise_empty),
      .full     (promise_full),
      .count    (promise_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promised_cells <= '0;
    end else if (pushout_issue || response_valid || promise_pop) begin
      promised_cells <= promised_cells
          + (pushout_issue ? count_t'(estimate) : '0)
          - ((response_valid && awaiting_q) ? count_t'(estimate_q) : '0)
          + (promise_push ? count_t'(response_cells) : '0)
          - (promise_pop ? count_t'(promise_head) : '0);
    end
  end

  // Room is checked on the count, which leaves space for a response in flight
  // verilator lint_off UNUSEDSIGNAL
  logic unused_signals;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_signals = ^{
          promise_full,
          response_frame.frame,
          response_frame.bytes,
          issue_frame.bytes,
          free_record.tail,
          free_record.cells,
          free_record.charge
      };

endmodule
