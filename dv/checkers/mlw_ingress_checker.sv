// Assertions on the write slot: admission contract, slot stability and frame completion.
module mlw_ingress_checker
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    localparam int unsigned PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Whole records are taken, and only some fields are checked.
    input logic ingress_admission_valid_s0,
    input slot_cell_t ingress_admission_cell_s0,
    input logic ingress_admission_advance_s0,
    input logic ingress_admission_valid_s1,
    input slot_cell_t ingress_admission_cell_s1,
    input logic ingress_admission_fire_s1,
    input logic admission_ingress_write_s1,
    input logic admission_ingress_drop_s1,
    input port_map_t admission_ingress_copies_s1,
    input logic buffer_ingress_ready_s1,
    input cell_id_t buffer_ingress_cell_s1,
    input logic ingress_buffer_write_s1,
    input cell_data_t ingress_buffer_data_s1,
    input logic ingress_buffer_link_s1,
    input logic ingress_buffer_chain_valid_s1,
    input chain_t ingress_buffer_chain_s1,
    input logic ingress_queue_record_valid_s1,
    input cell_id_t ingress_queue_record_frame_s1,
    input frame_record_t ingress_queue_record_s1,
    input logic ingress_replicator_valid_s1,
    input replicate_t ingress_replicator_frame_s1,

    input logic [NUM_PORTS-1:0] port_slot_request,
    input logic [NUM_PORTS-1:0] slot_port_grant,
    input logic [NUM_PORTS-1:0] select_s0,
    input logic [NUM_PORTS-1:0] select_s1,
    input logic slot_load_s0,
    input logic grant_valid_s0,
    input logic valid_s0,
    input logic [PORT_INDEX_W-1:0] port_s1,
    input frame_cells_t cells_s1
    // verilator lint_on UNUSEDSIGNAL
);

  // ADMISSION AND BUFFER CONTRACT
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_valid_s1 |-> admission_ingress_write_s1 ^ admission_ingress_drop_s1)
  else $error("admission answered neither or both of write and drop");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_valid_s1 && ingress_admission_cell_s1.error |-> admission_ingress_drop_s1)
  else $error("abort cell not dropped");

  assert property (@(posedge clk) disable iff (!rst_n) ingress_admission_valid_s1 |-> !$isunknown(
      {admission_ingress_write_s1, admission_ingress_drop_s1, buffer_ingress_ready_s1}
  ))
  else $error("slot answer unknown");

  // SLOT OCCUPANCY
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_port_grant))
  else $error("two cells granted in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_valid_s1 |-> select_s1 == (NUM_PORTS'(1) << port_s1))
  else $error("slot port select out of step with the slot cell");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_valid_s0 |-> select_s0 == (NUM_PORTS'(1) << ingress_admission_cell_s0.port))
  else $error("look-ahead port select out of step with its cell");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_valid_s1 |-> !port_slot_request[port_s1] && !slot_port_grant[port_s1])
  else $error("port offered a second cell while one is in the slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_valid_s0 |-> (port_slot_request & select_s0) == '0 &&
      (slot_port_grant & select_s0) == '0)
  else $error("port offered a second cell while one is in the look-ahead stage");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_valid_s0 && ingress_admission_valid_s1 |-> (select_s0 & select_s1) == '0)
  else $error("one port in both slot stages");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_advance_s0 == (!ingress_admission_valid_s1 || ingress_admission_fire_s1))
  else $error("look-ahead stage advances apart from the slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_valid_s0 && !ingress_admission_advance_s0 |-> slot_port_grant == '0)
  else $error("grant into an occupied look-ahead stage");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_valid_s0 && !ingress_admission_advance_s0 |=>
      ingress_admission_valid_s0 && $stable(
      ingress_admission_cell_s0
  ))
  else $error("look-ahead cell changed before it advanced");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_advance_s0 |=> ingress_admission_valid_s1 == $past(
      ingress_admission_valid_s0
  ) && (!ingress_admission_valid_s1 || ingress_admission_cell_s1 == $past(
      ingress_admission_cell_s0
  )))
  else $error("look-ahead cell lost on its way into the slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_valid_s1 && !ingress_admission_fire_s1 |=>
      ingress_admission_valid_s1 && $stable(
      ingress_admission_cell_s1
  ) && $stable(
      ingress_buffer_data_s1
  ))
  else $error("slot cell changed before it fired");

  assert property (@(posedge clk) disable iff (!rst_n)
      slot_load_s0 && grant_valid_s0 |=> valid_s0)
  else $error("granted cell lost");

  // FIRE AND WRITE
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_fire_s1 == (ingress_admission_valid_s1 &&
      (admission_ingress_drop_s1 || (admission_ingress_write_s1 && buffer_ingress_ready_s1))))
  else $error("fire does not follow the slot answers");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_buffer_write_s1 == (ingress_admission_fire_s1 && admission_ingress_write_s1))
  else $error("buffer write does not follow fire and write");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_buffer_link_s1 == (ingress_buffer_write_s1 && !ingress_admission_cell_s1.first))
  else $error("link write does not match a non-first written cell");

  // FRAME STATE
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_valid_s1 && ingress_admission_cell_s1.first |-> cells_s1 == '0)
  else $error("first cell while the port still holds written cells");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_valid_s1 && !ingress_admission_cell_s1.first |-> cells_s1 != '0)
  else $error("later cell of a frame with no written cell");

  assert property (@(posedge clk) disable iff (!rst_n) cells_s1 <= frame_cells_t'(MAX_FRAME_CELLS))
  else $error("frame longer than the largest frame");

  // PARTIAL CHAIN
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_buffer_chain_valid_s1 |->
      ingress_admission_fire_s1 && admission_ingress_drop_s1 && ingress_buffer_chain_s1.cells != '0)
  else $error("partial chain without a drop");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_admission_fire_s1 && admission_ingress_drop_s1 && !ingress_admission_cell_s1.first
      |-> ingress_buffer_chain_valid_s1)
  else $error("written cells of a dropped frame not released");

  // FRAME COMPLETION
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_queue_record_valid_s1 == (ingress_buffer_write_s1 && ingress_admission_cell_s1.last))
  else $error("frame record does not match a written last cell");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_replicator_valid_s1 == ingress_queue_record_valid_s1)
  else $error("replicator hand-off apart from the frame record");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_queue_record_valid_s1 |->
      (ingress_queue_record_s1.tail == buffer_ingress_cell_s1) &&
      (ingress_queue_record_s1.cells != '0) &&
      (ingress_queue_record_s1.cells <= frame_cells_t'(MAX_FRAME_CELLS)) &&
      (ingress_queue_record_s1.planned == count_copies(
      admission_ingress_copies_s1
  )) && (ingress_queue_record_s1.planned != '0))
  else $error("frame record fields out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_replicator_valid_s1 |->
      (ingress_replicator_frame_s1.frame.frame == ingress_queue_record_frame_s1) &&
      (ingress_replicator_frame_s1.frame.cells == ingress_queue_record_s1.cells) &&
      (ingress_replicator_frame_s1.copies == admission_ingress_copies_s1) &&
      ((ingress_replicator_frame_s1.copies >> NUM_PORTS) == '0) &&
      (ingress_replicator_frame_s1.frame.multicast == (ingress_queue_record_s1.planned > 1)))
  else $error("replicator hand-off disagrees with the frame record");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_replicator_valid_s1 |->
      32'(ingress_replicator_frame_s1.frame.bytes) + CELL_BYTES >
      32'(ingress_replicator_frame_s1.frame.cells) * CELL_BYTES &&
      32'(ingress_replicator_frame_s1.frame.bytes) <=
      32'(ingress_replicator_frame_s1.frame.cells) * CELL_BYTES)
  else $error("frame bytes do not fit the cell count");

endmodule

bind mlw_ingress mlw_ingress_checker #(.NUM_PORTS(NUM_PORTS)) u_ingress_checker (.*);
