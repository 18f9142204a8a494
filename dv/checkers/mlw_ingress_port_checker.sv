// Assertions on one ingress port: stream handshake, staging cells and the slot view.
module mlw_ingress_port_checker
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    localparam int unsigned CLASS_BITS = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int unsigned TUSER_W = CLASS_BITS + NUM_PORTS,
    localparam int unsigned FRAME_BEATS = MAX_FRAME_BYTES / BEAT_BYTES,
    localparam int unsigned FRAME_BEATS_W = $clog2(FRAME_BEATS + 1)
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Whole records are taken, and only some fields are checked.
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic [BEAT_BITS-1:0] s_axis_tdata,
    input logic [BEAT_BYTES-1:0] s_axis_tkeep,
    input logic s_axis_tlast,
    input logic [TUSER_W-1:0] s_axis_tuser,

    input logic port_slot_request,
    input slot_cell_t port_slot_cell,
    input cell_data_t port_slot_data,
    input logic slot_port_grant,
    input logic slot_port_fire,

    input logic port_csr_frame,
    input logic port_csr_error_destination,
    input logic port_csr_error_length,
    input logic port_csr_error_keep,

    input logic running,
    input logic [1:0] entry_full,
    input logic read_pointer,
    input logic write_pointer,
    input logic in_slot,
    input logic discard,
    input logic local_drop,
    input logic abort_cell,
    input logic drop_purge,
    input logic [FRAME_BEATS_W-1:0] frame_beats
    // verilator lint_on UNUSEDSIGNAL
);

  // RESET
  // Random initial state can hide the first falling edge of the reset, so the in-reset check
  // starts at the second clock edge. It has no disable, so tready is seen low on every later edge.
  logic reset_check_armed = 1'b0;

  always_ff @(posedge clk) reset_check_armed <= 1'b1;

  assert property (@(posedge clk) reset_check_armed && !rst_n |-> !s_axis_tready)
  else $error("tready high in reset");

  assert property (@(posedge clk) !running |-> !s_axis_tready)
  else $error("tready high before the port runs");

  // SLAVE HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tready))
  else $error("tready unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tready == (running && (entry_full != 2'b11)))
  else $error("tready low while a staging cell is free");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=>
      s_axis_tvalid && $stable(
      {s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser}
  ))
  else $error("source changed a beat before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tvalid))
  else $error("tvalid unknown");

  // STAGING CELLS
  assert property (@(posedge clk) disable iff (!rst_n) in_slot |-> entry_full[read_pointer])
  else $error("slot cell not staged");

  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_full != 2'b00) |-> entry_full[read_pointer])
  else $error("staged cell behind an empty head");

  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_full != 2'b11) && (entry_full != 2'b00) |-> read_pointer != write_pointer)
  else $error("staging pointers out of step");

  assert property (@(posedge clk) disable iff (!rst_n)
      port_slot_request |-> !port_slot_cell.error || (port_slot_cell.last && !port_slot_cell.first))
  else $error("abort cell not marked last");

  assert property (@(posedge clk) disable iff (!rst_n)
      port_slot_request && !port_slot_cell.error |->
      (port_slot_cell.fill != '0) && (port_slot_cell.fill <= cell_fill_t'(CELL_BYTES)) &&
      (port_slot_cell.last || (port_slot_cell.fill == cell_fill_t'(CELL_BYTES))))
  else $error("staged cell fill out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      port_slot_request && !port_slot_cell.error |->
      (port_slot_cell.destinations >> NUM_PORTS) == '0 &&
      port_slot_cell.destinations != '0)
  else $error("staged cell with a bad destination map");

  assert property (@(posedge clk) disable iff (!rst_n) frame_beats <= FRAME_BEATS_W'(FRAME_BEATS))
  else $error("frame beat count past the limit");

  // SLOT VIEW
  assert property (@(posedge clk) disable iff (!rst_n) slot_port_grant |-> port_slot_request)
  else $error("grant without a request");

  assert property (@(posedge clk) disable iff (!rst_n) slot_port_fire |-> in_slot)
  else $error("fire for a port with no cell in the slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_slot && !slot_port_fire |=> in_slot && $stable(
      port_slot_cell
  ) && $stable(
      port_slot_data
  ))
  else $error("slot cell changed before it fired");

  // ERROR HANDLING
  assert property (@(posedge clk) disable iff (!rst_n) !(local_drop && abort_cell))
  else $error("error handled both locally and by abort");

  assert property (@(posedge clk) disable iff (!rst_n)
      (local_drop || abort_cell) |-> !discard && !drop_purge)
  else $error("error handling while the frame is already discarded");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {port_csr_frame, port_csr_error_destination, port_csr_error_length, port_csr_error_keep}
  ))
  else $error("two statistics pulses in one cycle");

endmodule

bind mlw_ingress_port mlw_ingress_port_checker #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CLASSES(NUM_CLASSES)
) u_port_checker (.*);
