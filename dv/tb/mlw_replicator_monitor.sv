module mlw_replicator_monitor
  import mlw_pkg::*;
  import mlw_tb_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 4,
    parameter int unsigned NUM_CLASSES = 2
) (
    input logic clk,
    input logic in_reset,
    input longint cycle,
    input logic handoff_valid,  // ingress_replicator_valid_s1
    input replicate_t handoff,  // ingress_replicator_frame_s1
    input logic append_valid,  // replicator_queue_append_valid
    input queue_id_t append_queue,
    input frame_desc_t append_frame,
    input logic release_valid,  // replicator_admission_release_valid
    input logic release_protected,
    output logic drained,
    output longint frames,
    output longint appends,
    output longint protected_frames,
    output longint protected_overtakes,  // protected append between two copies of another frame
    output longint waiting_cycles,
    output longint waiting_appends
);

  localparam int LATENCY = 2;  // hand-off cycle to first append cycle
  localparam int PROTECTED_CLASS = NUM_CLASSES - 1;

  class pending_frame;
    replicate_t record;
    longint pushed;
    port_map_t left;  // copies not yet appended
  endclass

  pending_frame pending[2][$];  // index 1: protected class

  initial begin
    frames = 0;
    appends = 0;
    protected_frames = 0;
    protected_overtakes = 0;
    waiting_cycles = 0;
    waiting_appends = 0;
    drained = 1'b1;
  end

  function automatic bit eligible(pending_frame frame);
    return frame.pushed <= cycle - LATENCY;
  endfunction

  // APPENDS
  // Copies leave in FIFO order per class, lowest destination port first, one per cycle, with
  // the protected FIFO served first. The FIFO slot returns with the last copy.
  function automatic void check_append();
    bit protected_waiting = pending[1].size() != 0 && eligible(pending[1][0]);
    bit other_waiting = pending[0].size() != 0 && eligible(pending[0][0]);
    int queue = int'(append_queue);
    int port = queue / NUM_CLASSES;
    int class_id = queue % NUM_CLASSES;
    int fifo = int'(class_id == PROTECTED_CLASS);
    pending_frame frame;
    port_map_t lowest;

    if (protected_waiting || other_waiting) begin
      waiting_cycles++;
      waiting_appends += longint'(append_valid);
    end
    if (!append_valid) begin
      if (protected_waiting || other_waiting) begin
        fail($sformatf("replicator: no append at cycle %0d while a frame waits", cycle));
      end
      if (release_valid)
        fail($sformatf("replicator: release without an append at cycle %0d", cycle));
      return;
    end

    if (queue >= NUM_PORTS * NUM_CLASSES) fail($sformatf("replicator: append to queue %0d", queue));
    if (fifo == 0 && protected_waiting) begin
      fail($sformatf("replicator: protected frame waited behind another class at cycle %0d", cycle
           ));
    end
    if (pending[fifo].size() == 0) begin
      fail($sformatf(
           "replicator: append to queue %0d at cycle %0d with no frame pending", queue, cycle));
    end
    frame  = pending[fifo][0];
    lowest = frame.left & ~(frame.left - 1'b1);
    if (class_id != int'(frame.record.class_id)) begin
      fail($sformatf(
           "replicator: append for class %0d, expected %0d", class_id, frame.record.class_id));
    end
    if (port_map_t'(1) << port != lowest) begin
      fail($sformatf(
           "replicator: append to port %0d at cycle %0d, expected the lowest remaining copy in %h",
           port,
           cycle,
           frame.left
           ));
    end
    if (append_frame != frame.record.frame) begin
      fail($sformatf(
           "replicator: appended frame description %h, handed over %h",
           append_frame,
           frame.record.frame
           ));
    end
    if (fifo == 1 && pending[0].size() != 0 && pending[0][0].left != pending[0][0].record.copies)
      protected_overtakes++;
    frame.left &= ~lowest;
    appends++;
    if (release_valid != (frame.left == '0)) begin
      fail($sformatf("replicator: FIFO slot return at cycle %0d does not match the last copy", cycle
           ));
    end
    if (frame.left == '0) begin
      if (release_protected != (fifo == 1)) fail("replicator: slot returned to the wrong FIFO");
      void'(pending[fifo].pop_front());
    end
  endfunction

  // HAND-OFFS
  // Admission promises a FIFO slot before the frame's first cell is written.
  function automatic void take_handoff();
    pending_frame frame = new();
    int fifo = int'(int'(handoff.class_id) == PROTECTED_CLASS);
    port_map_t present = port_map_t'((1 << NUM_PORTS) - 1);
    frame.record = handoff;
    frame.pushed = cycle;
    frame.left   = handoff.copies;
    if (handoff.copies == '0 || (handoff.copies & ~present) != '0) begin
      fail($sformatf("replicator: hand-off at cycle %0d with copies %h", cycle, handoff.copies));
    end
    if (handoff.frame.multicast != ($countones(handoff.copies) > 1)) begin
      fail($sformatf(
           "replicator: hand-off at cycle %0d marks multicast %0b for copies %h",
           cycle,
           handoff.frame.multicast,
           handoff.copies
           ));
    end
    pending[fifo].push_back(frame);
    if (pending[fifo].size() > int'(REPLICATOR_DEPTH)) begin
      fail($sformatf(
           "replicator: %0d frames in the FIFO of %0d at cycle %0d",
           pending[fifo].size(),
           REPLICATOR_DEPTH,
           cycle
           ));
    end
    frames++;
    if (fifo == 1) protected_frames++;
  endfunction

  always @(posedge clk) begin
    if (in_reset) begin
      foreach (pending[fifo]) pending[fifo].delete();
    end else begin
      check_append();
      if (handoff_valid) take_handoff();
    end
    drained = pending[0].size() == 0 && pending[1].size() == 0;
  end

endmodule
