// Quasi-longest queue: event compares against Max, a runner-up and a background scan.
module mlw_max_tracker
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 128,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES)
) (
    input logic clk,
    input logic rst_n,

    input count_t [NUM_QUEUES-1:0] queue_key,

    input logic append_valid,
    input logic [INDEX_W-1:0] append_queue,
    input logic removal_valid,
    input logic [INDEX_W-1:0] removal_queue,

    output logic [INDEX_W-1:0] max_queue,
    output logic [INDEX_W-1:0] runner_queue,
    output logic [INDEX_W-1:0] scan_queue
);

  // Candidate slots, in order of preference on equal keys
  localparam int unsigned SLOT_MAX = 0;
  localparam int unsigned SLOT_RUNNER = 1;
  localparam int unsigned SLOT_SCAN = 2;
  localparam int unsigned SLOT_APPEND = 3;
  localparam int unsigned SLOT_REMOVAL = 4;
  localparam int unsigned SLOTS = 5;

  logic append_valid_q;
  logic [INDEX_W-1:0] append_queue_q;
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0][INDEX_W-1:0] slot_queue;
  count_t [SLOTS-1:0] slot_key;
  logic [INDEX_W-1:0] max_next;
  logic [INDEX_W-1:0] runner_next;

  // APPEND COMPARE ONE CYCLE LATE
  // The queue length shows an append from the next cycle on, so the compare waits for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_valid_q <= 1'b0;
      append_queue_q <= '0;
    end else begin
      append_valid_q <= append_valid;
      append_queue_q <= append_queue;
    end
  end

  // CANDIDATES
  always_comb begin
    slot_queue[SLOT_MAX] = max_queue;
    slot_queue[SLOT_RUNNER] = runner_queue;
    slot_queue[SLOT_SCAN] = scan_queue;
    slot_queue[SLOT_APPEND] = append_queue_q;
    slot_queue[SLOT_REMOVAL] = removal_queue;
    slot_valid = '1;
    slot_valid[SLOT_APPEND] = append_valid_q;
    slot_valid[SLOT_REMOVAL] = removal_valid;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_key[slot] = queue_key[slot_queue[slot]];
    end
  end

  // NEW MAX
  // Every pair is compared in parallel and the candidate that beats all others wins.
  always_comb begin
    logic found;
    found = 1'b0;
    max_next = max_queue;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      logic wins;
      wins = slot_valid[slot];
      for (int unsigned other = 0; other < SLOTS; other++) begin
        if (other != slot && slot_valid[other]) begin
          if (other > slot) begin
            wins = wins && (slot_key[slot] >= slot_key[other]);
          end else begin
            wins = wins && (slot_key[slot] > slot_key[other]);
          end
        end
      end
      if (wins && !found) begin
        found = 1'b1;
        max_next = slot_queue[slot];
      end
    end
  end

  // NEW RUNNER-UP
  // The heaviest candidate other than the new Max, keeping the current runner-up on ties.
  always_comb begin
    logic [SLOTS-1:0] eligible;
    logic [SLOTS-1:0] rank;
    logic found;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      eligible[slot] = slot_valid[slot] && (slot_queue[slot] != max_next);
    end
    found = 1'b0;
    runner_next = runner_queue;
    rank = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      logic wins;
      wins = eligible[slot];
      for (int unsigned other = 0; other < SLOTS; other++) begin
        if (other != slot && eligible[other]) begin
          if (other == SLOT_RUNNER) begin
            wins = wins && (slot_key[slot] > slot_key[other]);
          end else if (slot == SLOT_RUNNER || other > slot) begin
            wins = wins && (slot_key[slot] >= slot_key[other]);
          end else begin
            wins = wins && (slot_key[slot] > slot_key[other]);
          end
        end
      end
      rank[slot] = wins;
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (rank[slot] && !found) begin
        found = 1'b1;
        runner_next = slot_queue[slot];
      end
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_queue <= '0;
      runner_queue <= '0;
      scan_queue <= '0;
    end else begin
      max_queue <= max_next;
      runner_queue <= runner_next;
      scan_queue <= (scan_queue == INDEX_W'(NUM_QUEUES - 1)) ? '0 : scan_queue + 1'b1;
    end
  end

endmodule
