// Cell buffer unit testbench top: the full and the small buffer, one selected by +cells.
module mlw_cell_buffer_tb;

  logic clk;
  int unsigned cells;
  string mode;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("test=%s", mode)) begin
      mode = "random";
    end
    if (!$value$plusargs("cells=%d", cells) || (cells != 4096 && cells != 32)) begin
      $display("RESULT cell_buffer_%s FAIL +cells must be 4096 or 32", mode);
      $fatal(1, "unsupported buffer size");
    end
  end

  mlw_cell_buffer_harness #(.NUM_CELLS(4096)) u_full (.clk(clk));

  mlw_cell_buffer_harness #(.NUM_CELLS(32)) u_small (.clk(clk));

endmodule
