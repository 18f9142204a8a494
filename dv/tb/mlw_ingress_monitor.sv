module mlw_ingress_monitor
  import mlw_tb_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned CLASS_BITS = 3,
  localparam int unsigned TUSER_W = CLASS_BITS + NUM_PORTS
) (
  input logic clk,
  input int port,
  input logic rst_n,
  input longint cycle,
  input logic tvalid,
  input logic tready,
  input logic [63:0] tdata,
  input logic [7:0] tkeep,
  input logic tlast,
  input logic [TUSER_W-1:0] tuser
);

  // One copy of the code for all ports
  /* verilator no_inline_module */

  mlw_frame frame;
  bit in_frame;
  int bytes;
  int cell_beats;
  int cell_index;
  mlw_error_e error;

  function automatic void observe();
    mlw_error_e found;
    found = ERR_NONE;

    // First beat
    if (!in_frame) begin
      frame = scoreboard.lookup(frame_key(int'(tdata[7:0]), int'(tdata[63:32])));
      if (frame == null || int'(tdata[7:0]) != port) begin
        fail($sformatf(
             "ingress %0d cycle %0d: beat %016h starts no frame of this port", port, cycle, tdata));
      end
      if (int'(tuser[NUM_PORTS-1:0]) != frame.dest ||
          int'(tuser[TUSER_W-1:NUM_PORTS]) != frame.class_id) begin
        fail($sformatf("testbench: lookup gave tuser %0h for %s", tuser, frame_name(frame)));
      end
      in_frame = 1'b1;
      bytes = 0;
      cell_beats = 0;
      cell_index = 0;
      error = ERR_NONE;
      if (tuser[NUM_PORTS-1:0] == '0) found = ERR_DEST;
    end

    // Faults in the order of the error table
    if (error == ERR_NONE && found == ERR_NONE) begin
      if (bytes + $countones(tkeep) > FRAME_MAX_BYTES) found = ERR_LENGTH;
      else if (!keep_well_formed(tkeep, tlast)) found = ERR_KEEP;
    end
    bytes += $countones(tkeep);

    // Cells as the write slot sees them
    if (error == ERR_NONE) begin
      if (found != ERR_NONE) begin
        error = found;
        scoreboard.ingress_cell(frame, cell_index, tlast, 1'b1, cycle);
      end else begin
        cell_beats++;
        if (cell_beats == 8 || tlast) begin
          scoreboard.ingress_cell(frame, cell_index, tlast, 1'b0, cycle);
          cell_index++;
          cell_beats = 0;
        end
      end
    end

    if (tlast) begin
      scoreboard.ingress_done(frame, error, cycle);
      in_frame = 1'b0;
    end
  endfunction

  function automatic void clear();
    in_frame = 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear();
    else if (tvalid && tready) observe();
  end

endmodule
