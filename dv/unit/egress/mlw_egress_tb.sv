// Egress unit testbench top: the V16, V8 and small builds run the same scenario side by side.
module mlw_egress_tb;

  logic clk = 1'b0;
  logic [2:0] done;
  logic [2:0] failed;
  string test_name;
  string result_name;  // the list line's own name, when it differs from the test
  longint watchdog_cycles;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  mlw_egress_env #(
      .NUM_PORTS  (16),
      .NUM_CLASSES(8)
  ) u_env_v16 (
      .clk   (clk),
      .done  (done[0]),
      .failed(failed[0])
  );

  mlw_egress_env #(
      .NUM_PORTS  (8),
      .NUM_CLASSES(8)
  ) u_env_v8 (
      .clk   (clk),
      .done  (done[1]),
      .failed(failed[1])
  );

  mlw_egress_env #(
      .NUM_PORTS  (4),
      .NUM_CLASSES(2)
  ) u_env_small (
      .clk   (clk),
      .done  (done[2]),
      .failed(failed[2])
  );

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "egress_smoke";
    end
    if (!$value$plusargs("name=%s", result_name)) begin
      result_name = test_name;
    end
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) begin
      watchdog_cycles = 400000;
    end
  end

  // RESULT
  // The tests raise Verilator's error limit so that a failed checker assertion is reported here.
  always @(posedge clk) begin
    if (u_env_v16.u_dut.u_egress_checker.failures + u_env_v8.u_dut.u_egress_checker.failures
        + u_env_small.u_dut.u_egress_checker.failures != 0) begin
      $display("RESULT %s FAIL checker assertion, see the first error above", result_name);
      $fatal(1, "checker assertion");
    end else if (failed != '0) begin
      string reason;
      reason = failed[0] ? u_env_v16.failure : failed[1] ? u_env_v8.failure : u_env_small.failure;
      $display("RESULT %s FAIL %s", result_name, reason);
      $fatal(1, "test failed");
    end else if (done == '1) begin
      $display("RESULT %s PASS", result_name);
      $finish;
    end else if (cycle > watchdog_cycles) begin
      $display("RESULT %s FAIL watchdog after %0d cycles", result_name, cycle);
      $fatal(1, "watchdog");
    end
  end

endmodule
