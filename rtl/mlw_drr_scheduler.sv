// Frame choice for one egress port: strict priority on top, deficit round robin below.
module mlw_drr_scheduler
  import mlw_pkg::*;
#(
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned DRR_CLASSES = NUM_CLASSES - 1,
    localparam int unsigned DEFICIT_W   = QUANTUM_W + 1
) (
    input logic clk,
    input logic rst_n,

    // QUEUE STATE
    input count_t [NUM_CLASSES-1:0] queue_frames,
    input entry_desc_t [NUM_CLASSES-1:0] queue_head,
    input logic [NUM_CLASSES-1:0] queue_head_valid,
    input quantum_t [NUM_CLASSES-1:0] csr_quantum,

    // CHOICE
    output logic choice_valid,
    output class_id_t choice_class,
    output entry_id_t choice_entry,
    input logic choice_taken,

    // OUTCOME
    input logic outcome_valid,
    input logic outcome_done,
    input frame_bytes_t outcome_bytes
);

  localparam int unsigned CLASS_INDEX_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;

  typedef logic [DEFICIT_W-1:0] deficit_t;
  typedef logic [CLASS_INDEX_W-1:0] class_index_t;

  localparam class_index_t PROTECTED_CLASS = class_index_t'(NUM_CLASSES - 1);

  logic [NUM_CLASSES-1:0] backlogged;
  class_index_t turn;
  deficit_t [NUM_CLASSES-1:0] deficit;  // the protected class keeps none

  logic turn_fits;
  logic next_found;
  class_index_t next_class;
  class_index_t choice_index;
  deficit_t choice_budget;

  logic pending_drr;
  class_index_t pending_class;
  deficit_t pending_budget;
  logic commit;
  deficit_t commit_deficit;

  // BACKLOG
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      backlogged[c] = (queue_frames[c] != '0);
    end
  end

  // CURRENT TURN
  assign turn_fits = backlogged[turn]
      && (DEFICIT_W'(queue_head[turn].frame.bytes) <= deficit[turn]);

  // NEXT BACKLOGGED CLASS AFTER THE TURN
  // The search wraps round to the turn itself, which then starts a new round with a fresh quantum.
  always_comb begin
    next_found = 1'b0;
    next_class = '0;
    for (int unsigned offset = 1; offset <= DRR_CLASSES; offset++) begin
      int unsigned position;
      position = int'(turn) + offset;
      if (position >= DRR_CLASSES) begin
        position = position - DRR_CLASSES;
      end
      if (!next_found && backlogged[position]) begin
        next_found = 1'b1;
        next_class = class_index_t'(position);
      end
    end
  end

  // CHOICE
  // A backlogged class whose head entry is still being refreshed holds the choice for that cycle
  // rather than passing its turn, so the shares stay exact.
  always_comb begin
    choice_valid  = 1'b0;
    choice_index  = turn;
    choice_budget = deficit[turn];
    if (backlogged[PROTECTED_CLASS]) begin
      choice_valid = queue_head_valid[PROTECTED_CLASS];
      choice_index = PROTECTED_CLASS;
    end else if (turn_fits) begin
      choice_valid = queue_head_valid[turn];
    end else if (next_found) begin
      choice_valid  = queue_head_valid[next_class];
      choice_index  = next_class;
      choice_budget = deficit[next_class] + DEFICIT_W'(csr_quantum[next_class]);
    end
  end

  assign choice_class = class_id_t'(choice_index);
  assign choice_entry = queue_head[choice_index].entry;

  // PENDING CHOICE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_drr <= 1'b0;
      pending_class <= '0;
      pending_budget <= '0;
    end else if (choice_taken) begin
      pending_drr <= (choice_index != PROTECTED_CLASS);
      pending_class <= choice_index;
      pending_budget <= choice_budget;
    end
  end

  assign commit = outcome_valid && outcome_done && pending_drr;
  assign commit_deficit = (pending_budget >= DEFICIT_W'(outcome_bytes))
      ? pending_budget - DEFICIT_W'(outcome_bytes) : '0;

  // TURN AND DEFICITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn <= '0;
    end else if (commit) begin
      turn <= pending_class;
    end
  end

  assign deficit[PROTECTED_CLASS] = '0;

  for (genvar c = 0; c < DRR_CLASSES; c++) begin : g_deficit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deficit[c] <= '0;
      end else if (!backlogged[c]) begin
        deficit[c] <= '0;
      end else if (commit && (pending_class == class_index_t'(c))) begin
        deficit[c] <= commit_deficit;
      end
    end
  end

endmodule
