// Held cells of the admission engine and the cell pool tests of the slot.
module mlw_admission_held
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 128,
    parameter int unsigned HEADROOM_CELLS = 32,
    parameter int unsigned HELD_RESET = 64,
    localparam int unsigned QUEUE_INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned HELD_W = COUNT_W + QUEUE_INDEX_W
) (
    input logic clk,
    input logic rst_n,

    input count_t buffer_free_cells,
    input count_t [NUM_QUEUES-1:0] used,
    input count_t [NUM_QUEUES-1:0] csr_reserve,

    // EVENTS OF THIS CYCLE
    input logic [QUEUE_INDEX_W-1:0] free_queue,
    input frame_cells_t cells_freed,
    input logic reserve_write,
    input logic [QUEUE_INDEX_W-1:0] write_queue,
    input count_t write_value,
    input logic write_charge_hit,  // the slot charges the queue being written
    input logic [QUEUE_INDEX_W-1:0] slot_charge_queue,
    input frame_cells_t slot_charged,
    input logic [HELD_W-1:0] reserve_raise,

    // REGISTERED SLOT OUTCOME
    input logic outcome_released,
    input logic outcome_charged,

    // USED AND RESERVE OF THE QUEUES THAT CHANGE
    output count_t free_used,
    output count_t free_reserve,
    output count_t write_reserve,
    output logic [COUNT_W:0] write_used_mid,
    output logic [COUNT_W:0] release_used,
    output count_t release_reserve,

    // POOLS
    output logic [HELD_W-1:0] held_cells,
    output logic [HELD_W-1:0] held_cells_d2,
    output count_t shared_free,
    output logic shared_any,
    output logic shared_above_headroom,
    output logic raised_room
);

  typedef logic [HELD_W-1:0] held_t;
  typedef logic [COUNT_W:0] amount_t;

  // Reserve not yet consumed, never below zero
  function automatic held_t unused_reserve(count_t reserve, amount_t consumed);
    amount_t unused;
    unused = {1'b0, reserve} - consumed;
    return ({1'b0, reserve} > consumed) ? held_t'(unused) : '0;
  endfunction

  held_t  held_kept_q;  // held cells by slot outcome
  held_t  held_released_q;
  held_t  held_charged_q;
  held_t  held_cells_d1_q;
  held_t  held_cells_d2_q;

  // HELD CELLS
  // A running total of max(0, reserve - used) over the queues. The events of a cycle are applied
  // in the order free record, RESERVE write, slot, so only the slot terms wait for the decision.
  held_t  free_unused_old;
  held_t  free_unused_new;
  held_t  free_delta;
  count_t write_used;
  held_t  write_delta;
  held_t  release_unused_old;
  held_t  release_unused_new;
  held_t  release_delta;
  logic   charge_lands;

  assign free_used = used[free_queue];
  assign free_reserve = csr_reserve[free_queue];
  assign free_unused_old = unused_reserve(free_reserve, {1'b0, free_used});
  assign free_unused_new = unused_reserve(free_reserve, {1'b0, free_used} - amount_t'(cells_freed));
  assign free_delta = free_unused_new - free_unused_old;

  assign write_used = used[write_queue];
  assign write_reserve = csr_reserve[write_queue];
  assign write_used_mid = {1'b0, write_used} -
      ((free_queue == write_queue) ? amount_t'(cells_freed) : '0);
  assign write_delta = reserve_write ? unused_reserve(
      write_value, write_used_mid
  ) - unused_reserve(
      write_reserve, write_used_mid
  ) : '0;

  assign release_used = {1'b0, used[slot_charge_queue]} -
      ((free_queue == slot_charge_queue) ? amount_t'(cells_freed) : '0);
  assign release_reserve = (reserve_write && write_queue == slot_charge_queue) ?
      write_value : csr_reserve[slot_charge_queue];
  assign release_unused_old = unused_reserve(release_reserve, release_used);
  assign release_unused_new = unused_reserve(
      release_reserve, release_used - amount_t'(slot_charged)
  );
  assign release_delta = release_unused_new - release_unused_old;

  // A cell is charged only below the reserve, so it lowers held by one, unless a RESERVE write
  // to the same queue in this cycle leaves it at or above the new reserve.
  assign charge_lands = !(reserve_write && write_charge_hit) ||
      (write_used_mid < {1'b0, write_value});

  // The total is registered for each slot outcome, and the registered outcome picks one.
  held_t held_cells_base;

  assign held_cells = outcome_released ? held_released_q :
      outcome_charged ? held_charged_q : held_kept_q;
  assign held_cells_base = held_cells + free_delta + write_delta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_kept_q <= held_t'(HELD_RESET);
      held_released_q <= held_t'(HELD_RESET);
      held_charged_q <= held_t'(HELD_RESET);
      held_cells_d1_q <= held_t'(HELD_RESET);
      held_cells_d2_q <= held_t'(HELD_RESET);
    end else begin
      held_kept_q <= held_cells_base;
      held_released_q <= held_cells_base + release_delta;
      held_charged_q <= held_cells_base - held_t'(charge_lands);
      held_cells_d1_q <= held_cells;
      held_cells_d2_q <= held_cells_d1_q;
    end
  end

  assign held_cells_d2 = held_cells_d2_q;

  // POOLS
  // The slot compares the free cells with held cells plus each bound, summed from flops, so the
  // free count meets one compare and no subtractor.
  held_t free_cells;
  logic [HELD_W:0] held_headroom;
  logic [HELD_W:0] held_less_raise;

  assign free_cells = HELD_W'(buffer_free_cells);
  assign shared_free = (free_cells > held_cells) ? count_t'(free_cells - held_cells) : '0;
  assign held_headroom = {1'b0, held_cells} + (HELD_W + 1)'(HEADROOM_CELLS);
  assign held_less_raise = {1'b0, held_cells} - {1'b0, reserve_raise};
  assign shared_any = free_cells > held_cells;
  assign shared_above_headroom = {1'b0, free_cells} > held_headroom;
  assign raised_room = held_less_raise[HELD_W] || ({1'b0, free_cells} > held_less_raise);

endmodule
