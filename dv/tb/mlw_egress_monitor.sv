module mlw_egress_monitor
  import mlw_tb_pkg::*;
(
  input logic clk,
  input int port,
  input logic rst_n,
  input longint cycle,
  input logic tvalid,
  input logic tready,
  input logic [63:0] tdata,
  input logic [7:0] tkeep,
  input logic tlast
);

  // One copy of the code for all ports
  /* verilator no_inline_module */

  mlw_frame frame;
  bit presented;
  int beat;

  function automatic void clear();
    frame = null;
    presented = 1'b0;
    beat = 0;
  endfunction

  function automatic void observe();
    if (tvalid && !presented) begin
      frame = scoreboard.egress_first(port, tdata, cycle);
      presented = 1'b1;
      beat = 0;
    end

    if (tvalid && tready) begin
      logic [63:0] expected_data;
      logic [7:0] expected_keep;
      bit expected_last;
      expected_data = beat_data(frame.port, frame.seq, frame.length, beat);
      expected_keep = beat_keep(frame.length, beat);
      expected_last = beat == beat_count(frame.length) - 1;
      if (tkeep != expected_keep || tlast != expected_last) begin
        fail($sformatf(
             "port %0d cycle %0d: %s beat %0d has tkeep %02h tlast %0b, expected %02h %0b",
             port,
             cycle,
             frame_name(
                 frame
             ),
             beat,
             tkeep,
             tlast,
             expected_keep,
             expected_last
             ));
      end
      for (int i = 0; i < 8; i++) begin
        if (expected_keep[i] && tdata[8*i+:8] != expected_data[8*i+:8]) begin
          fail($sformatf(
               "port %0d cycle %0d: %s beat %0d data %016h, expected %016h",
               port,
               cycle,
               frame_name(
                   frame
               ),
               beat,
               tdata,
               expected_data
               ));
        end
      end
      if (beat % 8 == 7 || tlast) scoreboard.egress_cell(port, frame, beat / 8, cycle);
      beat++;
      if (tlast) begin
        scoreboard.egress_done(port, frame, cycle, setup.check_egress_gap);
        presented = 1'b0;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear();
    else observe();
  end

endmodule
