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
    input logic [HELD_W-1:0] raise_add,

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

  typedef logic [HELD_W-1:0] held_t;
  typedef logic [OWED_W-1:0] owed_t;

  function automatic held_t add_saturated(held_t total, held_t amount);
    logic [HELD_W:0] sum;
    sum = {1'b0, total} + {1'b0, amount};
    return sum[HELD_W] ? '1 : sum[HELD_W-1:0];
  endfunction

  logic [NUM_PORTS-1:0] guard_q;
  held_t raise_q;
  held_t shortfall_q;  // sum of queue_shortfall_q
  owed_t [NUM_QUEUES-1:0] queue_shortfall_q;
  logic tail_write_d1_q;
  logic [COUNT_W:0] write_used_d1_q;
  owed_t write_owed_d1_q;
  owed_t write_old_shortfall_d1_q;  // written queue, as left by the write's cycle

  // GUARD
  // The slot port's bit is kept apart, so only one gate follows the slot decision.
  logic [NUM_PORTS-1:0] guard_others;
  logic guard_slot;
  logic guard_empty;

  assign guard_others = (guard_q | (tail_write ? flight_others : '0)) & flight_others;
  assign guard_slot   = (guard_q[slot_port] || tail_write) && flight_slot;
  assign guard_empty  = (guard_others == '0) && !guard_slot;

  // SHORTFALL
  // The owed reserve and used count of the written queue are taken as they stand after the
  // write's cycle, so the shortfall is formed one cycle later. The old shortfall of that queue is
  // selected in the write's cycle instead, which keeps the queue decode out of the slot path.
  logic [COUNT_W:0] unused_d1;
  owed_t shortfall_add;
  held_t shortfall;
  owed_t write_old_shortfall;

  assign unused_d1 = ({1'b0, write_value_d1} > write_used_d1_q) ?
      {1'b0, write_value_d1} - write_used_d1_q : '0;
  assign shortfall_add = ((COUNT_W + 1)'(write_owed_d1_q) > unused_d1) ?
      owed_t'((COUNT_W + 1)'(write_owed_d1_q) - unused_d1) : '0;
  assign shortfall = tail_write_d1_q ?
      shortfall_q - held_t'(write_old_shortfall_d1_q) + held_t'(shortfall_add) : shortfall_q;
  assign shortfall_add_d1 = tail_write_d1_q ? held_t'(shortfall_add) : '0;
  assign raise = raise_q;

  // A write in the cycle after another to the same queue finds that queue's new value only here.
  assign write_old_shortfall = (tail_write_d1_q && write_queue_d1 == write_queue) ? shortfall_add :
      queue_shortfall_q[write_queue];

  // What the tail-drop need keeps of the shortfall when the guard stays set
  assign shortfall_carry = shortfall - (tail_write ? held_t'(write_old_shortfall) : '0);
  assign shortfall_clear = guard_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= '0;
      raise_q <= '0;
      shortfall_q <= '0;
    end else begin
      guard_q <= guard_others;
      guard_q[slot_port] <= guard_slot;
      raise_q <= guard_empty ? '0 : add_saturated(raise_q, tail_write ? raise_add : '0);
      shortfall_q <= guard_empty ? '0 : shortfall;
    end
  end

  // A write replaces the shortfall of its own queue, so writing one queue again never counts
  // the same owed cells twice.
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_shortfall
    logic replaced;

    assign replaced = tail_write_d1_q && (write_queue_d1 == QUEUE_INDEX_W'(queue));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_shortfall_q[queue] <= '0;
      end else if (guard_empty) begin
        queue_shortfall_q[queue] <= '0;
      end else if (replaced) begin
        queue_shortfall_q[queue] <= shortfall_add;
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
