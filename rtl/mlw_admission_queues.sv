// Per-queue counters of the admission engine and the tests that the write slot reads from them.
module mlw_admission_queues
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned CLASS_INDEX_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int unsigned QUEUE_INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned PENDING_FRAMES_W = $clog2(2 * REPLICATOR_DEPTH + 1),
    localparam int unsigned OWED_W = $clog2(NUM_PORTS * MAX_FRAME_CELLS + 1)
) (
    input logic clk,
    input logic rst_n,

    // SLOT OF THIS CYCLE
    input logic cell_written,
    input logic first_written,
    input logic frame_released,
    input logic cell_charged,
    input logic owed_leaving,
    input logic owed_entering,
    input logic [NUM_PORTS-1:0] frame_copies,
    input logic [CLASS_INDEX_W-1:0] frame_class,
    input logic [QUEUE_INDEX_W-1:0] frame_charge_queue,
    input logic [QUEUE_INDEX_W-1:0] slot_charge_queue,  // before the slot
    input frame_cells_t slot_written,
    input frame_cells_t slot_charged,
    input frame_cells_t rest_before,
    input frame_cells_t rest_owed_after,

    // APPENDS AND FREE RECORDS
    input logic append_valid,
    input logic [QUEUE_INDEX_W-1:0] append_queue,
    input frame_cells_t append_cells,
    input logic free_valid,
    input logic [QUEUE_INDEX_W-1:0] free_queue,
    input frame_cells_t free_cells,

    // QUEUE STATE AND CONFIGURATION
    input count_t [ NUM_QUEUES-1:0] queue_length,
    input count_t [ NUM_QUEUES-1:0] queue_frames,
    input count_t [NUM_CLASSES-1:0] csr_class_limit,
    input count_t [ NUM_QUEUES-1:0] csr_reserve,

    // SLOT OF THE LAST CYCLE
    output logic outcome_released,
    output logic outcome_charged,

    // COUNTS OF THIS CYCLE
    output count_t [NUM_QUEUES-1:0] pending_q,  // without the slot of the last cycle
    output logic [NUM_QUEUES-1:0][PENDING_FRAMES_W-1:0] pending_frames,
    output count_t [NUM_QUEUES-1:0] used,
    output logic [NUM_QUEUES-1:0][OWED_W-1:0] reserved_rest,

    // QUEUE TESTS
    output logic [NUM_QUEUES-1:0] queue_at_limit,
    output logic [NUM_QUEUES-1:0] queue_entry_reserved,
    output logic [NUM_QUEUES-1:0] queue_entry_within,
    output logic [NUM_QUEUES-1:0] queue_open,
    output logic [NUM_QUEUES-1:0] queue_room,
    output logic [NUM_QUEUES-1:0] queue_room_any  // room above zero
);

  typedef logic [CLASS_INDEX_W-1:0] class_index_t;
  typedef logic [QUEUE_INDEX_W-1:0] queue_index_t;
  typedef logic [PENDING_FRAMES_W-1:0] pending_frames_t;
  typedef logic [OWED_W-1:0] owed_t;
  typedef logic [COUNT_W+1:0] margin_t;

  // Sign of a + b - c - 1 + carry. A carry-save layer folds the three terms into two, so one carry
  // chain decides each test where an adder and a comparator used to follow each other.
  function automatic logic sum_negative(count_t a, count_t b, count_t c, logic carry);
    margin_t x;
    margin_t y;
    margin_t z;
    margin_t sum;
    margin_t shifted_carries;
    x = margin_t'(a);
    y = margin_t'(b);
    z = ~margin_t'(c);
    shifted_carries = (((x & y) | (x & z) | (y & z)) << 1) | margin_t'(carry);
    sum = (x ^ y ^ z) + shifted_carries;
    return sum[COUNT_W+1];
  endfunction

  // Slot outcome, applied to the counters in the next cycle
  typedef struct packed {
    logic written;
    logic first;
    logic released;
    logic charged;
    logic owed_leaving;
    logic owed_entering;
    logic [NUM_PORTS-1:0] copies;
    class_index_t class_index;
    queue_index_t frame_queue;  // charge queue of the port's frame before the slot
    queue_index_t charge_queue;  // charge queue after the slot
    frame_cells_t frame_written;
    frame_cells_t frame_charged;
    frame_cells_t rest_before;
    frame_cells_t rest_owed_after;
  } slot_outcome_t;

  // STATE
  // Each register takes the slot of a cycle one cycle late. The outputs without the suffix add that
  // slot, and every decision reads them.
  slot_outcome_t outcome_q;
  count_t [NUM_QUEUES-1:0] pending;  // read by the checker
  pending_frames_t [NUM_QUEUES-1:0] pending_frames_q;
  count_t [NUM_QUEUES-1:0] used_q;
  owed_t [NUM_QUEUES-1:0] reserved_rest_q;

  assign outcome_released = outcome_q.released;
  assign outcome_charged  = outcome_q.charged;

  // QUEUE TESTS
  // The tests of every queue are formed in parallel from flops, and the slot selects the bits of its
  // class. Selecting the counters first put the class decode ahead of the adders in the slot path.
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_test
    logic [COUNT_W+1:0] room_taken;

    assign room_taken = (COUNT_W + 2)'(used[queue]) + (COUNT_W + 2)'(reserved_rest[queue]);

    assign queue_at_limit[queue] = !sum_negative(
        queue_length[queue], pending[queue], csr_class_limit[queue%NUM_CLASSES], 1'b1
    );
    assign queue_entry_reserved[queue] = sum_negative(
        queue_frames[queue], count_t'(pending_frames[queue]), csr_reserve[queue], 1'b1
    );
    assign queue_entry_within[queue] = sum_negative(
        queue_frames[queue], count_t'(pending_frames[queue]), csr_reserve[queue], 1'b0
    );
    assign queue_open[queue] = used[queue] < csr_reserve[queue];
    assign queue_room[queue] = room_taken + (COUNT_W + 2)'(MAX_FRAME_CELLS) <=
        (COUNT_W + 2)'(csr_reserve[queue]);
    assign queue_room_any[queue] = room_taken < (COUNT_W + 2)'(csr_reserve[queue]);
  end

  // SLOT OUTCOME
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_q <= '0;
    end else begin
      outcome_q <= '{
          written: cell_written,
          first: first_written,
          released: frame_released,
          charged: cell_charged,
          owed_leaving: owed_leaving,
          owed_entering: owed_entering,
          copies: frame_copies,
          class_index: frame_class,
          frame_queue: slot_charge_queue,
          charge_queue: frame_charge_queue,
          frame_written: slot_written,
          frame_charged: slot_charged,
          rest_before: rest_before,
          rest_owed_after: rest_owed_after
      };
    end
  end

  // PENDING, PENDING FRAMES, USED AND RESERVED REST PER QUEUE
  // Each queue adds the registered slot outcome to its flops, and its register then takes this
  // cycle's append, free record and rest changes on top. The steps of the outcome are formed once.
  count_t pending_step_released;
  count_t used_step_returned;
  owed_t  rest_step_left;
  owed_t  rest_step_moved;

  assign pending_step_released = '0 - count_t'(outcome_q.frame_written);
  assign used_step_returned = '0 - count_t'(outcome_q.frame_charged);
  assign rest_step_left = '0 - owed_t'(outcome_q.rest_before);
  assign rest_step_moved = owed_t'(outcome_q.rest_owed_after) - owed_t'(outcome_q.rest_before);

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    logic member;
    logic charged_here;
    logic returned_here;
    logic left_here;
    logic entered_here;
    logic appended;
    logic freed_here;
    count_t pending_step;
    pending_frames_t frames_step;
    count_t used_step;
    owed_t rest_step;

    assign member = outcome_q.copies[queue/NUM_CLASSES] &&
        (outcome_q.class_index == class_index_t'(queue % NUM_CLASSES));
    assign charged_here = outcome_q.charged && (outcome_q.charge_queue == queue_index_t'(queue));
    assign returned_here = outcome_q.released && (outcome_q.frame_queue == queue_index_t'(queue));
    assign left_here = outcome_q.owed_leaving && (outcome_q.frame_queue == queue_index_t'(queue));
    assign entered_here = outcome_q.owed_entering &&
        (outcome_q.charge_queue == queue_index_t'(queue));
    assign appended = append_valid && (append_queue == queue_index_t'(queue));
    assign freed_here = free_valid && (free_queue == queue_index_t'(queue));

    assign pending_step = !member ? '0 : outcome_q.written ? count_t'(1) :
        outcome_q.released ? pending_step_released : '0;
    assign frames_step = !member ? '0 : outcome_q.first ? pending_frames_t'(1) :
        outcome_q.released ? '1 : '0;
    assign used_step = charged_here ? count_t'(1) : returned_here ? used_step_returned : '0;
    assign rest_step = (left_here && entered_here) ? rest_step_moved :
        left_here ? rest_step_left : entered_here ? owed_t'(outcome_q.rest_owed_after) : '0;

    assign pending[queue] = pending_q[queue] + pending_step;
    assign pending_frames[queue] = pending_frames_q[queue] + frames_step;
    assign used[queue] = used_q[queue] + used_step;
    assign reserved_rest[queue] = reserved_rest_q[queue] + rest_step;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[queue] <= '0;
        pending_frames_q[queue] <= '0;
      end else if ((member && (outcome_q.written || outcome_q.released)) || appended) begin
        pending_q[queue] <= pending[queue] - (appended ? count_t'(append_cells) : '0);
        pending_frames_q[queue] <= pending_frames[queue] - pending_frames_t'(appended);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        used_q[queue] <= '0;
      end else if (charged_here || returned_here || freed_here) begin
        used_q[queue] <= used[queue] - (freed_here ? count_t'(free_cells) : '0);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reserved_rest_q[queue] <= '0;
      end else if (left_here || entered_here) begin
        reserved_rest_q[queue] <= reserved_rest[queue];
      end
    end
  end

endmodule
