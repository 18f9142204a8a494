// Entry pool of the admission engine: promised entries, held entries and the entries the slot sees.
module mlw_admission_entries
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_QUEUES = 128,
    parameter int unsigned HELD_RESET = 64,
    localparam int unsigned QUEUE_INDEX_W = $clog2(NUM_QUEUES),
    localparam int unsigned HELD_W = COUNT_W + QUEUE_INDEX_W,
    localparam int unsigned PENDING_FRAMES_W = $clog2(2 * REPLICATOR_DEPTH + 1),
    localparam int unsigned RANK_W = $clog2(NUM_PORTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // QUEUES
    input count_t queue_free_entries,
    input count_t [NUM_QUEUES-1:0] queue_frames,
    input logic [NUM_QUEUES-1:0][PENDING_FRAMES_W-1:0] pending_frames,
    input count_t [NUM_QUEUES-1:0] csr_reserve,

    // SLOT OF THIS CYCLE
    input logic first_written,
    input logic frame_released,
    input logic [NUM_PORTS-1:0] accepted,
    input logic [NUM_PORTS-1:0] accepted_reserved,  // accepted inside their entry reserve
    input logic [NUM_PORTS-1:0] released_copies,
    input logic [NUM_PORTS-1:0] released_within,  // released at or below their entry reserve
    input logic append_valid,

    // REMOVALS, ONE CYCLE LATE
    input logic dequeue_done,
    input logic [QUEUE_INDEX_W-1:0] dequeue_queue,
    input logic pushout_done,
    input logic [QUEUE_INDEX_W-1:0] pushout_queue,

    // RESERVE WRITE OF THE LAST CYCLE
    input logic write_valid_d1,
    input logic [QUEUE_INDEX_W-1:0] write_queue_d1,
    input count_t write_old_d1,
    input count_t write_value_d1,

    output logic [2*NUM_PORTS-1:0] free_levels,  // without the copies of the slot just before
    output logic [2*NUM_PORTS-1:0] shared_levels,
    output logic [RANK_W-1:0] accepted_before,
    output count_t shared_entries,
    output count_t held_entries
);

  localparam int unsigned REMOVALS_PER_CYCLE = 2;  // dequeue port and pushout port
  localparam logic [HELD_W-1:0] COUNT_LIMIT = HELD_W'({COUNT_W{1'b1}});

  typedef logic [HELD_W-1:0] held_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [COUNT_W:0] amount_t;

  // Balanced adder tree, so the count of the slot's copies is log2(NUM_PORTS) adders deep
  function automatic rank_t ones(logic [NUM_PORTS-1:0] mask);
    rank_t [NUM_PORTS-1:0] partial;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      partial[port] = rank_t'(mask[port]);
    end
    for (int unsigned span = 1; span < NUM_PORTS; span = span * 2) begin
      for (int unsigned port = 0; port + span < NUM_PORTS; port = port + 2 * span) begin
        partial[port] = partial[port] + partial[port+span];
      end
    end
    return partial[0];
  endfunction

  function automatic held_t unused_reserve(count_t reserve, amount_t consumed);
    amount_t unused;
    unused = {1'b0, reserve} - consumed;
    return ({1'b0, reserve} > consumed) ? held_t'(unused) : '0;
  endfunction

  count_t total_pending_frames_q;  // the slot's copies one cycle late
  count_t total_pending_frames;
  count_t pending_base;  // promised entries without the slot just before
  held_t held_entries_q;
  held_t held_entries_d1_q;
  logic [NUM_PORTS-1:0] accepted_d1_q;
  logic [NUM_PORTS-1:0] taken_d1_q;
  rank_t given_d1_q;
  rank_t returned_d1_q;
  rank_t returned_d2_q;

  // PROMISED ENTRIES
  // The slot's copies are registered as masks and counted in the next cycle, so no count or add
  // follows the slot decision. The register holds the total without them.
  assign accepted_before = ones(accepted_d1_q);
  assign pending_base = total_pending_frames_q - count_t'(returned_d1_q);
  assign total_pending_frames = pending_base + count_t'(accepted_before);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_pending_frames_q <= '0;
    end else begin
      total_pending_frames_q <= total_pending_frames - count_t'(append_valid);
    end
  end

  // HELD ENTRIES
  // A running total of max(0, reserve - frames - pending frames), one cycle behind, because
  // removals are seen in their response, after the queue state has changed. The copies of the
  // slot are applied first, then the removals, then the RESERVE write.
  amount_t dequeue_consumed;
  amount_t pushout_consumed;
  amount_t write_consumed;
  count_t dequeue_reserve;
  count_t pushout_reserve;
  logic dequeue_given;
  logic pushout_given;
  held_t unused_old;
  held_t unused_new;
  held_t write_delta;
  rank_t taken;
  held_t held_entries_next;

  assign dequeue_consumed = {1'b0, queue_frames[dequeue_queue]} +
      amount_t'(pending_frames[dequeue_queue]);
  assign pushout_consumed = {1'b0, queue_frames[pushout_queue]} +
      amount_t'(pending_frames[pushout_queue]);
  assign write_consumed = {1'b0, queue_frames[write_queue_d1]} +
      amount_t'(pending_frames[write_queue_d1]);
  assign dequeue_reserve = (write_valid_d1 && write_queue_d1 == dequeue_queue) ?
      write_old_d1 : csr_reserve[dequeue_queue];
  assign pushout_reserve = (write_valid_d1 && write_queue_d1 == pushout_queue) ?
      write_old_d1 : csr_reserve[pushout_queue];
  assign dequeue_given = dequeue_done && (dequeue_consumed < {1'b0, dequeue_reserve});
  assign pushout_given = pushout_done && (pushout_consumed < {1'b0, pushout_reserve});
  assign unused_old = unused_reserve(write_old_d1, write_consumed);
  assign unused_new = unused_reserve(write_value_d1, write_consumed);
  assign write_delta = write_valid_d1 ? unused_new - unused_old : '0;

  assign taken = ones(taken_d1_q);
  assign held_entries_next = held_entries_q + write_delta + held_t'(dequeue_given) +
      held_t'(pushout_given) + held_t'(given_d1_q) - held_t'(taken);

  // The slot's copies taken inside their reserve are registered as a mask and counted here, so
  // no count follows the slot decision.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_entries_q <= held_t'(HELD_RESET);
      held_entries_d1_q <= held_t'(HELD_RESET);
      accepted_d1_q <= '0;
      taken_d1_q <= '0;
      given_d1_q <= '0;
      returned_d1_q <= '0;
      returned_d2_q <= '0;
    end else begin
      held_entries_q <= held_entries_next;
      held_entries_d1_q <= held_entries_q;
      accepted_d1_q <= first_written ? accepted : '0;
      taken_d1_q <= first_written ? accepted_reserved : '0;
      given_d1_q <= frame_released ? ones(released_within) : '0;
      returned_d1_q <= frame_released ? ones(released_copies) : '0;
      returned_d2_q <= returned_d1_q;
    end
  end

  // ENTRIES SEEN BY THE SLOT
  // Held entries are two cycles late, so the bound adds the copies dropped in those two cycles
  // and four entries for the removals of those cycles.
  held_t  held_entries_bound;
  count_t free_entries;

  assign held_entries_bound = held_entries_d1_q + HELD_W'(returned_d1_q) + HELD_W'(returned_d2_q) +
      HELD_W'(2 * REMOVALS_PER_CYCLE);
  assign free_entries = (queue_free_entries > total_pending_frames) ?
      queue_free_entries - total_pending_frames : '0;
  assign shared_entries = (HELD_W'(free_entries) > held_entries_bound) ?
      count_t'(HELD_W'(free_entries) - held_entries_bound) : '0;

  // Level l is set while free (or shared) entries, before the copies of the slot just before,
  // exceed l. The slot selects the level of its rank plus those copies. Each level compares the
  // queue manager's count with a threshold summed from flops, to keep the subtractors above out of
  // the slot path.
  logic [HELD_W:0] shared_floor;

  assign shared_floor = {1'b0, HELD_W'(pending_base)} + {1'b0, held_entries_bound};

  always_comb begin
    for (int unsigned level = 0; level < 2 * NUM_PORTS; level++) begin
      free_levels[level] = {1'b0, queue_free_entries} > ({1'b0, pending_base} + (COUNT_W +
          1)'(level));
      shared_levels[level] = (HELD_W + 1)'(queue_free_entries) > (shared_floor + (HELD_W +
          1)'(level));
    end
  end
  assign held_entries = (held_entries_d1_q > COUNT_LIMIT) ? '1 : count_t'(held_entries_d1_q);

endmodule
