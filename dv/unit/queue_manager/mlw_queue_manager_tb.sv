// Unit testbench top of the queue manager: one bench per build size, chosen by +size.
module mlw_queue_manager_tb;

  localparam time CLOCK_PERIOD = 10ns;
  localparam time TIME_LIMIT = 20ms;

  logic  clk;
  string size;
  string mode;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  mlw_queue_manager_bench #(
      .NUM_PORTS  (16),
      .NUM_CLASSES(8),
      .NUM_CELLS  (4096),
      .SIZE_NAME  ("full")
  ) u_full (
      .clk(clk)
  );

  mlw_queue_manager_bench #(
      .NUM_PORTS  (8),
      .NUM_CLASSES(8),
      .NUM_CELLS  (4096),
      .SIZE_NAME  ("v8")
  ) u_v8 (
      .clk(clk)
  );

  mlw_queue_manager_bench #(
      .NUM_PORTS  (4),
      .NUM_CLASSES(2),
      .NUM_CELLS  (32),
      .SIZE_NAME  ("small")
  ) u_small (
      .clk(clk)
  );

  // WATCHDOG
  initial begin
    if (!$value$plusargs("size=%s", size)) size = "small";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    #1;
    if (!(u_full.selected || u_v8.selected || u_small.selected)) begin
      $display("RESULT qm_%s_%s FAIL no bench of that size", size, mode);
      $fatal(1, "unknown size");
    end
    #(TIME_LIMIT);
    $display("RESULT qm_%s_%s FAIL watchdog: time limit reached", size, mode);
    $fatal(1, "watchdog");
  end

endmodule
