// Unit testbench top of the register block: one bench per build, chosen by +build.
module mlw_csr_tb;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mlw_csr_bench #(
    .BUILD_NAME  ("v16"),
    .NUM_PORTS   (16),
    .NUM_CLASSES (8),
    .NUM_CELLS   (4096),
    .EXACT_VICTIM(1'b0)
  ) u_bench_v16 (
    .clk(clk)
  );

  mlw_csr_saturation_bench #(
    .BUILD_NAME ("v16"),
    .NUM_PORTS  (16),
    .NUM_CLASSES(8)
  ) u_saturation_v16 (
    .clk(clk)
  );

  mlw_csr_bench #(
    .BUILD_NAME  ("v8"),
    .NUM_PORTS   (8),
    .NUM_CLASSES (8),
    .NUM_CELLS   (4096),
    .EXACT_VICTIM(1'b1)
  ) u_bench_v8 (
    .clk(clk)
  );

  mlw_csr_saturation_bench #(
    .BUILD_NAME ("v8"),
    .NUM_PORTS  (8),
    .NUM_CLASSES(8)
  ) u_saturation_v8 (
    .clk(clk)
  );

  mlw_csr_bench #(
    .BUILD_NAME  ("small"),
    .NUM_PORTS   (4),
    .NUM_CLASSES (2),
    .NUM_CELLS   (32),
    .EXACT_VICTIM(1'b0)
  ) u_bench_small (
    .clk(clk)
  );

  mlw_csr_saturation_bench #(
    .BUILD_NAME ("small"),
    .NUM_PORTS  (4),
    .NUM_CLASSES(2)
  ) u_saturation_small (
    .clk(clk)
  );

  initial begin
    string build;
    string test;
    if (!$value$plusargs("test=%s", test)) test = "none";
    if (!$value$plusargs("build=%s", build) || !(build inside {"v16", "v8", "small"})) begin
      $display("RESULT csr_%s FAIL no build named by +build", test);
      $fatal(1, "no build named by +build");
    end
  end

endmodule
