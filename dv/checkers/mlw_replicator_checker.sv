// Assertions on the replicator: FIFO occupancy, copy walk order and append rate.
module mlw_replicator_checker
  import mlw_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Whole records are taken, and only some fields are checked.
    input logic ingress_replicator_valid_s1,
    input replicate_t ingress_replicator_frame_s1,
    input logic replicator_queue_append_valid,
    input queue_id_t replicator_queue_append_queue,
    input frame_desc_t replicator_queue_append_frame,
    input logic replicator_admission_release_valid,
    input logic replicator_admission_release_protected,

    input logic push_protected,
    input logic push_other,
    input logic pop_protected,
    input logic pop_other,
    input logic empty_protected,
    input logic empty_other,
    input logic full_protected,
    input logic full_other,
    input logic use_protected,
    input logic [NUM_PORTS-1:0] served_protected,
    input logic [NUM_PORTS-1:0] served_other,
    input logic [NUM_PORTS-1:0] lowest,
    input replicate_t head
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned PROTECTED_CLASS = NUM_CLASSES - 1;

  // INCOMING FRAMES
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ingress_replicator_valid_s1))
  else $error("hand-off valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_replicator_valid_s1 |->
      (ingress_replicator_frame_s1.copies != '0) &&
      ((ingress_replicator_frame_s1.copies >> NUM_PORTS) == '0) &&
      (int'(ingress_replicator_frame_s1.class_id) < NUM_CLASSES) &&
      (ingress_replicator_frame_s1.frame.cells != '0) &&
      (ingress_replicator_frame_s1.frame.cells <= frame_cells_t'(MAX_FRAME_CELLS)))
  else $error("hand-off with no copy, a copy past the last port or a bad size");

  // FIFO OCCUPANCY
  // Admission promises every frame a FIFO slot, so an overflow is a broken promise.
  assert property (@(posedge clk) disable iff (!rst_n)
      push_protected |-> !full_protected || pop_protected)
  else $error("protected replicator FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) push_other |-> !full_other || pop_other)
  else $error("replicator FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) pop_protected |-> !empty_protected)
  else $error("protected FIFO popped while empty");

  assert property (@(posedge clk) disable iff (!rst_n) pop_other |-> !empty_other)
  else $error("FIFO popped while empty");

  assert property (@(posedge clk) disable iff (!rst_n) !(pop_protected && pop_other))
  else $error("two frames finished in one cycle");

  // COPY WALK
  assert property (@(posedge clk) disable iff (!rst_n)
      (!empty_protected || !empty_other) |-> (head_served() & ~head.copies[NUM_PORTS-1:0]) == '0)
  else $error("copy walk served a port outside the copy map");

  assert property (@(posedge clk) disable iff (!rst_n)
      (!empty_protected || !empty_other) |-> $onehot(
      lowest
  ) && ((lowest & head_served()) == '0))
  else $error("copy walk repeated a port or found none");

  assert property (@(posedge clk) disable iff (!rst_n)
      (!empty_protected || !empty_other) |-> (lowest & (lowest - 1'b1) & head.copies[NUM_PORTS-1:0]
      & ~head_served()) == '0)
  else $error("copy walk skipped a lower port");

  // APPENDS
  assert property (@(posedge clk) disable iff (!rst_n)
      (!empty_protected || !empty_other) |=> replicator_queue_append_valid)
  else $error("bubble in the appends while a frame waits");

  assert property (@(posedge clk) disable iff (!rst_n)
      !empty_protected |=>
      (int'(replicator_queue_append_queue) % NUM_CLASSES) == PROTECTED_CLASS)
  else $error("protected frame waited behind another class");

  assert property (@(posedge clk) disable iff (!rst_n)
      replicator_queue_append_valid |-> int'(replicator_queue_append_queue) < NUM_QUEUES)
  else $error("append to a queue that does not exist");

  assert property (@(posedge clk) disable iff (!rst_n)
      replicator_admission_release_valid |-> replicator_queue_append_valid)
  else $error("FIFO slot returned without an append");

  assert property (@(posedge clk) disable iff (!rst_n)
      replicator_queue_append_valid && !replicator_queue_append_frame.multicast |->
      replicator_admission_release_valid)
  else $error("unicast frame appended more than once");

  assert property (@(posedge clk) disable iff (!rst_n)
      replicator_admission_release_valid |->
      replicator_admission_release_protected ==
      ((int'(replicator_queue_append_queue) % NUM_CLASSES) == PROTECTED_CLASS))
  else $error("FIFO slot returned to the wrong FIFO");

  function automatic logic [NUM_PORTS-1:0] head_served();
    return use_protected ? served_protected : served_other;
  endfunction

endmodule

bind mlw_replicator mlw_replicator_checker #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CLASSES(NUM_CLASSES)
) u_replicator_checker (.*);
