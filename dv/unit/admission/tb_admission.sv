// Unit testbench of the admission engine: one environment per build, chosen by +build.
module tb_admission;

  mlw_admission_env #(
      .NUM_PORTS   (16),
      .NUM_CLASSES (8),
      .NUM_CELLS   (4096),
      .EXACT_VICTIM(1'b0),
      .BUILD       ("v16")
  ) u_v16 ();

  mlw_admission_env #(
      .NUM_PORTS   (8),
      .NUM_CLASSES (8),
      .NUM_CELLS   (4096),
      .EXACT_VICTIM(1'b1),
      .BUILD       ("v8")
  ) u_v8 ();

  mlw_admission_env #(
      .NUM_PORTS   (4),
      .NUM_CLASSES (2),
      .NUM_CELLS   (32),
      .EXACT_VICTIM(1'b0),
      .BUILD       ("small")
  ) u_small ();

  initial begin
    string build;
    if (!$value$plusargs(
            "build=%s", build
        ) || (build != "v16" && build != "v8" && build != "small")) begin
      $display("RESULT admission FAIL no +build=v16|v8|small");
      $fatal(1, "no build");
    end
  end

endmodule
