// Multicast replicator: appends one copy of a completed frame per cycle.
module mlw_replicator
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 16,
    parameter int unsigned NUM_CLASSES = 8
) (
    input logic clk,
    input logic rst_n,

    // COMPLETED FRAMES
    input logic ingress_replicator_valid_s1,
    input replicate_t ingress_replicator_frame_s1,

    // APPENDS
    output logic replicator_queue_append_valid,
    output queue_id_t replicator_queue_append_queue,
    output frame_desc_t replicator_queue_append_frame,

    // SLOT RETURN
    output logic replicator_admission_release_valid,
    output logic replicator_admission_release_protected
);

  localparam int unsigned PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned REPLICATE_W = $bits(replicate_t);
  localparam int unsigned FIFO_COUNT_W = $clog2(REPLICATOR_DEPTH + 1);
  localparam class_id_t PROTECTED_CLASS = class_id_t'(NUM_CLASSES - 1);

  // FIFOS
  logic push_protected;
  logic push_other;
  logic pop_protected;
  logic pop_other;
  replicate_t head_protected;
  replicate_t head_other;
  logic empty_protected;
  logic empty_other;
  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is only watched by the bound checker, since admission promises every frame a slot.
  logic full_protected;
  logic full_other;
  logic [FIFO_COUNT_W-1:0] count_protected;
  logic [FIFO_COUNT_W-1:0] count_other;
  // verilator lint_on UNUSEDSIGNAL

  // COPY WALK
  logic [NUM_PORTS-1:0] served_protected;  // copies of the head frame already appended
  logic [NUM_PORTS-1:0] served_other;
  logic append_any;
  logic use_protected;
  replicate_t head;
  logic [NUM_PORTS-1:0] remaining;
  logic [NUM_PORTS-1:0] lowest;
  logic [PORT_INDEX_W-1:0] lowest_index;
  logic last_copy;

  assign push_protected = ingress_replicator_valid_s1 &&
      (ingress_replicator_frame_s1.class_id == PROTECTED_CLASS);
  assign push_other = ingress_replicator_valid_s1 &&
      (ingress_replicator_frame_s1.class_id != PROTECTED_CLASS);

  mlw_fifo #(
      .WIDTH(REPLICATE_W),
      .DEPTH(REPLICATOR_DEPTH)
  ) u_protected_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_protected),
      .push_data(ingress_replicator_frame_s1),
      .pop      (pop_protected),
      .pop_data (head_protected),
      .empty    (empty_protected),
      .full     (full_protected),
      .count    (count_protected)
  );

  mlw_fifo #(
      .WIDTH(REPLICATE_W),
      .DEPTH(REPLICATOR_DEPTH)
  ) u_other_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_other),
      .push_data(ingress_replicator_frame_s1),
      .pop      (pop_other),
      .pop_data (head_other),
      .empty    (empty_other),
      .full     (full_other),
      .count    (count_other)
  );

  // HEAD SELECTION
  // A protected frame goes first, even between two copies of another frame.
  assign use_protected = !empty_protected;
  assign append_any = !empty_protected || !empty_other;
  assign head = use_protected ? head_protected : head_other;
  assign remaining = head.copies[NUM_PORTS-1:0] & ~(use_protected ? served_protected : served_other);

  // LOWEST PORT FIRST
  assign lowest = remaining & (~remaining + 1'b1);
  assign last_copy = (remaining & ~lowest) == '0;

  always_comb begin
    lowest_index = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (lowest[port]) begin
        lowest_index = lowest_index | PORT_INDEX_W'(port);
      end
    end
  end

  assign pop_protected = use_protected && last_copy;
  assign pop_other = !use_protected && !empty_other && last_copy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_protected <= '0;
    end else if (pop_protected) begin
      served_protected <= '0;
    end else if (use_protected) begin
      served_protected <= served_protected | lowest;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_other <= '0;
    end else if (pop_other) begin
      served_other <= '0;
    end else if (!use_protected && !empty_other) begin
      served_other <= served_other | lowest;
    end
  end

  // APPEND REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replicator_queue_append_valid <= 1'b0;
      replicator_admission_release_valid <= 1'b0;
      replicator_admission_release_protected <= 1'b0;
    end else begin
      replicator_queue_append_valid <= append_any;
      replicator_admission_release_valid <= append_any && last_copy;
      replicator_admission_release_protected <= use_protected;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replicator_queue_append_queue <= '0;
      replicator_queue_append_frame <= '0;
    end else if (append_any) begin
      replicator_queue_append_queue <= queue_id_t'(lowest_index) * queue_id_t'(NUM_CLASSES) +
          queue_id_t'(head.class_id);
      replicator_queue_append_frame <= head.frame;
    end
  end

endmodule
