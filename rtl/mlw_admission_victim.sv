// Queue keys and victim selection of the admission engine.
module mlw_admission_victim
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 128,
    parameter int unsigned NUM_CLASSES = 8,
    parameter bit EXACT_VICTIM = 1'b0,
    localparam int unsigned QUEUE_INDEX_W = $clog2(NUM_QUEUES)
) (
    input logic clk,
    input logic rst_n,

    // QUEUE STATE
    input count_t [NUM_QUEUES-1:0] queue_frames,
    input count_t [NUM_QUEUES-1:0] queue_length,
    input entry_desc_t [NUM_QUEUES-1:0] queue_head,
    input logic [NUM_QUEUES-1:0] queue_head_valid,
    input count_t [NUM_QUEUES-1:0] csr_reserve,

    // EVENTS
    input logic append_valid,
    input logic [QUEUE_INDEX_W-1:0] append_queue,
    input logic removal_valid,
    input logic [QUEUE_INDEX_W-1:0] removal_queue,

    output logic [QUEUE_INDEX_W-1:0] max_queue,
    output count_t max_key,
    output logic max_key_positive
);

  localparam int unsigned PROTECTED_CLASS = NUM_CLASSES - 1;

  count_t [NUM_QUEUES-1:0] queue_key;
  logic   [NUM_QUEUES-1:0] queue_key_positive;

  // QUEUE KEYS
  // key = len - reserve when the head frame can leave without taking the queue below its reserve.
  // A head that is not valid is taken as a maximum frame. The queue manager shows a valid head for
  // every queue that holds a copy, also in the cycle after a removal.
  always_comb begin
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      logic [COUNT_W:0] excess;
      count_t head_cells;
      excess = {1'b0, queue_length[queue]} - {1'b0, csr_reserve[queue]};
      head_cells = queue_head_valid[queue] ? count_t'(queue_head[queue].frame.cells) :
          count_t'(MAX_FRAME_CELLS);
      queue_key[queue] = '0;
      if ((queue % NUM_CLASSES) != PROTECTED_CLASS && queue_frames[queue] != '0 && !excess[COUNT_W]
          && excess[COUNT_W-1:0] >= head_cells) begin
        queue_key[queue] = excess[COUNT_W-1:0];
      end
      queue_key_positive[queue] = (queue_key[queue] != '0);
    end
  end

  // VICTIM SELECTION
  if (EXACT_VICTIM) begin : g_tree
    mlw_max_tree #(
        .NUM_QUEUES(NUM_QUEUES)
    ) u_max_tree (
        .clk      (clk),
        .rst_n    (rst_n),
        .queue_key(queue_key),
        .max_queue(max_queue)
    );

    // The tree reads every key in every cycle, so it needs no events.
    // verilator lint_off UNUSEDSIGNAL
    logic unused_events;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_events = ^{append_valid, append_queue, removal_valid, removal_queue};
  end else begin : g_tracker
    // verilator lint_off UNUSEDSIGNAL
    logic [QUEUE_INDEX_W-1:0] runner_queue;  // read by the checker
    logic [QUEUE_INDEX_W-1:0] scan_queue;  // read by the checker
    // verilator lint_on UNUSEDSIGNAL

    mlw_max_tracker #(
        .NUM_QUEUES(NUM_QUEUES)
    ) u_max_tracker (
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
  end

  // The slot selects one bit of Max, which keeps the key's zero test out of its path.
  assign max_key = queue_key[max_queue];
  assign max_key_positive = queue_key_positive[max_queue];

endmodule
