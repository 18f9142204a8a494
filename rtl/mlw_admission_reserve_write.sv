// What RESERVE writes in tail-drop mode leave behind for the frames in flight.
module mlw_admission_reserve_write
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_QUEUES = 128,
    localparam int unsigned PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned QUEUE_INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned HELD_W = COUNT_W + QUEUE_INDEX_W,
    localparam int unsigned OWED_W = $clog2(NUM_PORTS * MAX_FRAME_CELLS + 1)
) (
    input logic clk,
    input logic rst_n,

    // WRITE OF THIS CYCLE
    input logic reserve_write,
    input logic tail_write,
    input logic [QUEUE_INDEX_W-1:0] write_queue,
    input count_t write_value,
    input count_t write_reserve,  // value before the write
    input logic [COUNT_W:0] write_used_after,
    input logic [OWED_W-1:0] write_owed_after,

    // USED OR OWED CHANGED IN THIS CYCLE
    input logic free_change,
    input logic [QUEUE_INDEX_W-1:0] free_queue,
    input count_t free_reserve,
    input logic [COUNT_W:0] free_used_after,
    input logic [OWED_W-1:0] free_owed_after,
    input logic slot_change,
    input logic [QUEUE_INDEX_W-1:0] slot_queue,
    input count_t slot_reserve,
    input logic [COUNT_W:0] slot_used_after,
    input logic [OWED_W-1:0] slot_owed_after,

    // FRAMES IN FLIGHT AFTER THIS CYCLE
    input logic [NUM_PORTS-1:0] flight_others,
    input logic flight_slot,
    input logic [PORT_INDEX_W-1:0] slot_port,

    output logic [HELD_W-1:0] raise,
    output logic [HELD_W-1:0] shortfall_carry,
    output logic [HELD_W-1:0] shortfall_add_d1,
    output logic shortfall_clear,
    output logic write_valid_d1,
    output logic [QUEUE_INDEX_W-1:0] write_queue_d1,
    output count_t write_old_d1,
    output count_t write_value_d1
);

  localparam int unsigned FREE_LANE = 0;
  localparam int unsigned SLOT_LANE = 1;

  typedef logic [HELD_W-1:0] held_t;
  typedef logic [OWED_W-1:0] owed_t;
  typedef logic [QUEUE_INDEX_W-1:0] queue_index_t;
  typedef logic [COUNT_W:0] amount_t;

  // Used and owed of one queue after the cycle that changed them
  typedef struct packed {
    logic valid;
    queue_index_t index;
    count_t reserve;
    amount_t used;
    owed_t owed;
  } change_t;

  // Lowered shortfall of one queue, applied one cycle later
  typedef struct packed {
    logic valid;
    queue_index_t index;
    owed_t value;
    owed_t drop;
  } lowered_t;

  // Held plus shortfall of one queue, max(reserve - used, owed, 0)
  function automatic amount_t cover_of(count_t reserve, amount_t used, owed_t owed);
    amount_t unused;
    unused = ({1'b0, reserve} > used) ? {1'b0, reserve} - used : '0;
    return ((COUNT_W + 1)'(owed) > unused) ? (COUNT_W + 1)'(owed) : unused;
  endfunction

  function automatic owed_t shortfall_of(count_t reserve, amount_t used, owed_t owed);
    amount_t unused;
    unused = ({1'b0, reserve} > used) ? {1'b0, reserve} - used : '0;
    return ((COUNT_W + 1)'(owed) > unused) ? owed_t'((COUNT_W + 1)'(owed) - unused) : '0;
  endfunction

  logic [NUM_PORTS-1:0] guard_q;
  held_t raise_q;  // sum of queue_raise_q, less a queue whose write is being finished
  count_t [NUM_QUEUES-1:0] queue_raise_q;
  held_t shortfall_q;  // sum of queue_shortfall_q
  owed_t [NUM_QUEUES-1:0] queue_shortfall_q;
  logic tail_write_d1_q;
  amount_t write_used_d1_q;
  owed_t write_owed_d1_q;
  owed_t write_old_shortfall_d1_q;  // written queue, as left by the write's cycle
  change_t [1:0] change_q;
  lowered_t [1:0] lowered_q;
  held_t lowered_total_q;

  // GUARD
  // The slot port's bit is kept apart, so only one gate follows the slot decision.
  logic [NUM_PORTS-1:0] guard_others;
  logic guard_slot;
  logic guard_empty;

  assign guard_others = (guard_q | (tail_write ? flight_others : '0)) & flight_others;
  assign guard_slot   = (guard_q[slot_port] || tail_write) && flight_slot;
  assign guard_empty  = (guard_others == '0) && !guard_slot;

  // RAISE
  // A write moves the raise of its queue by the change of held plus shortfall that the new reserve
  // makes, with used and owed as they stand after the write's cycle. The move is therefore
  // finished one cycle later from registers and reaches the slot through the forward below. Until
  // then raise_q leaves out the written queue.
  // A queue's raise that reaches all ones stays there until the guard clears, so the sum of all
  // queues fits HELD_W and never wraps.
  typedef logic [HELD_W+1:0] move_t;

  logic   raise_pending_q;
  logic   raise_stuck_q;  // the written queue's raise was all ones
  count_t raise_old_q;
  count_t write_old_raise;
  owed_t  shortfall_add;  // new reserve
  move_t  raise_settled;
  count_t raise_new_d1;

  assign write_old_raise = (raise_pending_q && write_queue_d1 == write_queue) ? raise_new_d1 :
      queue_raise_q[write_queue];

  assign raise_settled = move_t'(raise_old_q) + move_t'(cover_of(
      write_value_d1, write_used_d1_q, write_owed_d1_q
  )) - move_t'(cover_of(
      write_old_d1, write_used_d1_q, write_owed_d1_q
  ));
  assign raise_new_d1 = raise_stuck_q ? '1 : raise_settled[HELD_W+1] ? '0 :
      (raise_settled > move_t'({COUNT_W{1'b1}})) ? '1 : count_t'(raise_settled);
  assign raise = raise_pending_q ? raise_q + held_t'(raise_new_d1) : raise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raise_q <= '0;
      raise_pending_q <= 1'b0;
      raise_stuck_q <= 1'b0;
      raise_old_q <= '0;
    end else begin
      raise_pending_q <= tail_write && !guard_empty;
      if (guard_empty) begin
        raise_q <= '0;
      end else if (tail_write) begin
        raise_q <= raise - held_t'(write_old_raise);
      end else begin
        raise_q <= raise;
      end
      if (tail_write) begin
        raise_stuck_q <= (write_old_raise == '1);
        raise_old_q   <= write_old_raise;
      end
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_raise
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_raise_q[queue] <= '0;
      end else if (guard_empty) begin
        queue_raise_q[queue] <= '0;
      end else if (raise_pending_q && write_queue_d1 == queue_index_t'(queue)) begin
        queue_raise_q[queue] <= raise_new_d1;
      end
    end
  end

  // SHORTFALL OF A WRITE
  // The owed reserve and used count of the written queue are taken as they stand after the
  // write's cycle, so the shortfall is formed one cycle later. The old shortfall of that queue is
  // selected in the write's cycle instead, which keeps the queue decode out of the slot path.
  // A write in pushout mode clears the shortfall of its queue at once.
  logic  pushout_write;
  held_t shortfall;
  held_t shortfall_kept;
  owed_t write_old_shortfall;

  assign pushout_write = reserve_write && !tail_write;

  assign shortfall_add = shortfall_of(write_value_d1, write_used_d1_q, write_owed_d1_q);
  assign shortfall = (tail_write_d1_q ?
      shortfall_q - held_t'(write_old_shortfall_d1_q) + held_t'(shortfall_add) : shortfall_q) -
      lowered_total_q;
  assign shortfall_add_d1 = tail_write_d1_q ? held_t'(shortfall_add) : '0;

  // LOWERED SHORTFALLS
  // A free record and the slot frame change used or owed of at most two queues per cycle, and
  // each such queue takes the smaller of its shortfall and the one its new counts give. The
  // counts are registered first and the shortfall in the next cycle, so the lowered value is
  // applied in the second cycle after the change and adds nothing to the slot path. A tail-drop
  // write to the queue sets its shortfall anew instead, so a change in the cycle of the write,
  // and one still under way when the written queue's new value lands, is dropped.
  change_t [1:0] change;
  lowered_t [1:0] lowered;
  owed_t [1:0] lowered_old;

  assign change[FREE_LANE] = '{
          valid: free_change && !(tail_write && write_queue == free_queue),
          index: free_queue,
          reserve: (reserve_write && write_queue == free_queue) ? write_value : free_reserve,
          used: free_used_after,
          owed: free_owed_after
      };
  assign change[SLOT_LANE] = '{
          valid: slot_change && !(tail_write && write_queue == slot_queue),
          index: slot_queue,
          reserve: (reserve_write && write_queue == slot_queue) ? write_value : slot_reserve,
          used: slot_used_after,
          owed: slot_owed_after
      };

  // A queue lowered at the end of this cycle is seen only through the forward.
  function automatic owed_t present_shortfall(queue_index_t queue);
    owed_t value;
    value = queue_shortfall_q[queue];
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (lowered_q[lane].valid && lowered_q[lane].index == queue) value = lowered_q[lane].value;
    end
    return value;
  endfunction

  for (genvar lane = 0; lane < 2; lane++) begin : g_lowered
    change_t changed;
    owed_t   present;
    owed_t   recomputed;

    assign changed = change_q[lane];
    assign present = present_shortfall(changed.index);
    assign lowered_old[lane] = (pushout_write && write_queue == changed.index) ? '0 : present;
    assign recomputed = shortfall_of(changed.reserve, changed.used, changed.owed);
    assign lowered[lane] = '{
            valid: changed.valid && !(tail_write && write_queue == changed.index),
            index: changed.index,
            value: (recomputed < lowered_old[lane]) ? recomputed : lowered_old[lane],
            drop: (recomputed < lowered_old[lane]) ? lowered_old[lane] - recomputed : '0
        };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_q <= '0;
      lowered_q <= '0;
      lowered_total_q <= '0;
    end else if (guard_empty) begin
      change_q <= '0;
      lowered_q <= '0;
      lowered_total_q <= '0;
    end else begin
      change_q <= change;
      lowered_q <= lowered;
      lowered_total_q <= (lowered[FREE_LANE].valid ? held_t'(lowered[FREE_LANE].drop) : '0) +
          (lowered[SLOT_LANE].valid ? held_t'(lowered[SLOT_LANE].drop) : '0);
    end
  end

  // A write in the cycle after another to the same queue finds that queue's new value only here.
  owed_t write_present;

  assign write_present = present_shortfall(write_queue);
  assign write_old_shortfall = (tail_write_d1_q && write_queue_d1 == write_queue) ? shortfall_add :
      write_present;

  // What the tail-drop need keeps of the shortfall when the guard stays set
  assign shortfall_kept = shortfall - (pushout_write ? held_t'(write_old_shortfall) : '0);
  assign shortfall_carry = shortfall_kept - (tail_write ? held_t'(write_old_shortfall) : '0);
  assign shortfall_clear = guard_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= '0;
      shortfall_q <= '0;
    end else begin
      guard_q <= guard_others;
      guard_q[slot_port] <= guard_slot;
      shortfall_q <= guard_empty ? '0 : shortfall_kept;
    end
  end

  // A write replaces the shortfall of its own queue, so writing one queue again never counts
  // the same owed cells twice.
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_shortfall
    logic cleared;
    logic replaced;
    logic [1:0] lowered_here;

    assign cleared = pushout_write && (write_queue == QUEUE_INDEX_W'(queue));
    assign replaced = tail_write_d1_q && (write_queue_d1 == QUEUE_INDEX_W'(queue));
    assign lowered_here[FREE_LANE] = lowered_q[FREE_LANE].valid &&
        lowered_q[FREE_LANE].index == QUEUE_INDEX_W'(queue);
    assign lowered_here[SLOT_LANE] = lowered_q[SLOT_LANE].valid &&
        lowered_q[SLOT_LANE].index == QUEUE_INDEX_W'(queue);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_shortfall_q[queue] <= '0;
      end else if (guard_empty || cleared) begin
        queue_shortfall_q[queue] <= '0;
      end else if (replaced) begin
        queue_shortfall_q[queue] <= shortfall_add;
      end else if (lowered_here[FREE_LANE]) begin
        queue_shortfall_q[queue] <= lowered_q[FREE_LANE].value;
      end else if (lowered_here[SLOT_LANE]) begin
        queue_shortfall_q[queue] <= lowered_q[SLOT_LANE].value;
      end
    end
  end

  // WRITE, ONE CYCLE LATER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_d1  <= 1'b0;
      tail_write_d1_q <= 1'b0;
      write_queue_d1  <= '0;
      write_old_d1    <= '0;
      write_value_d1  <= '0;
      write_used_d1_q <= '0;
      write_owed_d1_q <= '0;
      write_old_shortfall_d1_q <= '0;
    end else begin
      write_valid_d1  <= reserve_write;
      tail_write_d1_q <= tail_write;
      if (reserve_write) begin
        write_queue_d1  <= write_queue;
        write_old_d1    <= write_reserve;
        write_value_d1  <= write_value;
        write_used_d1_q <= write_used_after;
        write_owed_d1_q <= write_owed_after;
      end
      if (tail_write) begin
        write_old_shortfall_d1_q <= guard_empty ? '0 : write_old_shortfall;
      end
    end
  end

endmodule
