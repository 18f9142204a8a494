// Register block wired to the testbench interface for one build.
module mlw_csr_bench
  import mlw_pkg::*;
  import mlw_csr_tb_pkg::*;
  import mlw_csr_test_pkg::*;
#(
  parameter string BUILD_NAME = "v16",
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned NUM_CLASSES = 8,
  parameter int unsigned NUM_CELLS = 4096,
  parameter bit EXACT_VICTIM = 1'b0,
  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES
) (
  input logic clk
);

  mlw_csr_if harness (.clk(clk));

  // DEVICE UNDER TEST
  count_t   [NUM_CLASSES-1:0] csr_class_limit;
  count_t   [ NUM_QUEUES-1:0] csr_reserve;
  quantum_t [NUM_CLASSES-1:0] csr_quantum;

  assign harness.csr_class_limit = (MAX_CLASSES * COUNT_W)'(csr_class_limit);
  assign harness.csr_reserve = (MAX_QUEUES * COUNT_W)'(csr_reserve);
  assign harness.csr_quantum = (MAX_CLASSES * QUANTUM_W)'(csr_quantum);

  mlw_csr #(
    .NUM_PORTS   (NUM_PORTS),
    .NUM_CLASSES (NUM_CLASSES),
    .NUM_CELLS   (NUM_CELLS),
    .EXACT_VICTIM(EXACT_VICTIM)
  ) u_dut (
    .clk                           (clk),
    .rst_n                         (harness.rst_n),
    .psel                          (harness.psel),
    .penable                       (harness.penable),
    .pwrite                        (harness.pwrite),
    .paddr                         (harness.paddr),
    .pwdata                        (harness.pwdata),
    .prdata                        (harness.prdata),
    .pready                        (harness.pready),
    .pslverr                       (harness.pslverr),
    .csr_class_limit               (csr_class_limit),
    .csr_reserve                   (csr_reserve),
    .csr_pushout_enable            (harness.csr_pushout_enable),
    .csr_quantum                   (csr_quantum),
    .buffer_free_cells             (harness.buffer_free_cells),
    .queue_free_entries            (harness.queue_free_entries),
    .admission_csr_held_cells      (harness.admission_csr_held_cells),
    .admission_csr_held_entries    (harness.admission_csr_held_entries),
    .admission_csr_max_queue       (harness.admission_csr_max_queue),
    .admission_csr_max_key         (harness.admission_csr_max_key),
    .queue_length                  (harness.queue_length[NUM_QUEUES-1:0]),
    .ingress_csr_frame             (harness.ingress_csr_frame[NUM_PORTS-1:0]),
    .ingress_csr_error_destination (harness.ingress_csr_error_destination[NUM_PORTS-1:0]),
    .ingress_csr_error_length      (harness.ingress_csr_error_length[NUM_PORTS-1:0]),
    .ingress_csr_error_keep        (harness.ingress_csr_error_keep[NUM_PORTS-1:0]),
    .egress_csr_frame              (harness.egress_csr_frame[NUM_PORTS-1:0]),
    .admission_csr_drop_valid      (harness.admission_csr_drop_valid),
    .admission_csr_drop_class      (harness.admission_csr_drop_class),
    .admission_csr_drop_copies     (harness.admission_csr_drop_copies),
    .queue_admission_response_valid(harness.queue_admission_response_valid),
    .queue_admission_response_done (harness.queue_admission_response_done),
    .queue_admission_response_queue(harness.queue_admission_response_queue)
  );

  // TEST
  // The saturation test runs in its own bench, with narrow counters.
  initial begin
    string build;
    mlw_csr_test test;
    test = new(harness, BUILD_NAME, NUM_PORTS, NUM_CLASSES, NUM_CELLS, EXACT_VICTIM);
    if ($value$plusargs(
            "build=%s", build
        ) && build == BUILD_NAME && !$test$plusargs(
            "test=saturation"
        )) begin
      test.run();
    end else begin
      test.hold();
    end
  end

endmodule
