// Saturation test of the statistics counters, built with narrow counters to reach the top quickly.
module mlw_csr_saturation_bench
  import mlw_pkg::*;
#(
  parameter string BUILD_NAME = "v16",
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned NUM_CLASSES = 8,
  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
  localparam int unsigned CLASS_BITS = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
  localparam int unsigned PORT_BITS = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
  localparam int unsigned QUEUE_BITS = PORT_BITS + CLASS_BITS
) (
  input logic clk
);

  localparam int unsigned WIDTH = 4;
  localparam int COUNT_TOP = (1 << WIDTH) - 1;
  localparam int PORT_KINDS = 5;

  logic rst_n;
  logic [NUM_PORTS-1:0] rx;
  logic [NUM_PORTS-1:0] tx;
  logic [NUM_PORTS-1:0] destination;
  logic [NUM_PORTS-1:0] length;
  logic [NUM_PORTS-1:0] keep;
  logic drop_valid;
  class_id_t drop_class;
  port_map_t drop_copies;
  logic response_valid;
  logic response_done;
  queue_id_t response_queue;
  count_t [NUM_QUEUES-1:0] queue_length;
  logic clear_drop;
  logic clear_pushout;
  logic clear_port;
  logic [QUEUE_BITS-1:0] clear_queue;
  logic [PORT_BITS-1:0] clear_port_index;
  logic [2:0] clear_kind;
  logic [QUEUE_BITS-1:0] read_queue;
  logic [PORT_BITS-1:0] read_port_index;
  logic [2:0] read_kind;
  logic [WIDTH-1:0] read_drop;
  logic [WIDTH-1:0] read_pushout;
  count_t read_watermark;
  logic [WIDTH-1:0] read_port_statistic;

  mlw_csr_statistics #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CLASSES(NUM_CLASSES),
    .STATISTIC_W(WIDTH)
  ) u_statistics (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .ingress_csr_frame             (rx),
    .egress_csr_frame              (tx),
    .ingress_csr_error_destination (destination),
    .ingress_csr_error_length      (length),
    .ingress_csr_error_keep        (keep),
    .admission_csr_drop_valid      (drop_valid),
    .admission_csr_drop_class      (drop_class),
    .admission_csr_drop_copies     (drop_copies),
    .queue_admission_response_queue(response_queue),
    .queue_admission_response_valid(response_valid),
    .queue_admission_response_done (response_done),
    .queue_length                  (queue_length),
    .clear_drop                    (clear_drop),
    .clear_pushout                 (clear_pushout),
    .clear_watermark               (1'b0),
    .clear_port                    (clear_port),
    .clear_queue                   (clear_queue),
    .clear_port_index              (clear_port_index),
    .clear_kind                    (clear_kind),
    .read_queue                    (read_queue),
    .read_port_index               (read_port_index),
    .read_kind                     (read_kind),
    .read_drop                     (read_drop),
    .read_pushout                  (read_pushout),
    .read_watermark                (read_watermark),
    .read_port_statistic           (read_port_statistic)
  );

  // MODEL
  // Counts per counter, stopped at the top. An event of cycle N reaches the counter at the end of
  // cycle N+1, and a clear at the end of its own cycle removes the event of cycle N-1.
  int drop_expected[NUM_QUEUES];
  int pushout_expected[NUM_QUEUES];
  int port_expected[NUM_PORTS][PORT_KINDS];
  string test_name;

  function automatic void fail(string reason);
    $display("RESULT %s FAIL %s", test_name, reason);
    $fatal(1, "%s", reason);
  endfunction

  function automatic int bump(int value);
    return (value < COUNT_TOP) ? value + 1 : value;
  endfunction

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  function automatic void quiet();
    {rx, tx, destination, length, keep} = '0;
    drop_valid = 1'b0;
    drop_copies = port_map_t'($urandom());
    response_valid = 1'($urandom());
    response_done = 1'b0;
    {clear_drop, clear_pushout, clear_port} = '0;
  endfunction

  // Every counter of the queue and of every port counts once in this cycle.
  function automatic void all_events(int queue_index);
    {rx, tx, destination, length, keep} = '1;
    drop_valid = 1'b1;
    drop_class = CLASS_W'(queue_index % NUM_CLASSES);
    drop_copies = '1;
    response_valid = 1'b1;
    response_done = 1'b1;
    response_queue = QUEUE_W'(queue_index);
  endfunction

  task automatic check_all(int queue_index);
    read_queue = QUEUE_BITS'(queue_index);
    #1;
    if (read_watermark != '0) fail("watermark moved with no queue length");
    if (int'(read_pushout) != pushout_expected[queue_index]) begin
      fail($sformatf(
           "pushout count %0d of queue %0d, expected %0d",
           read_pushout,
           queue_index,
           pushout_expected[queue_index]
           ));
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      read_queue = QUEUE_BITS'(port * NUM_CLASSES + queue_index % NUM_CLASSES);
      read_port_index = PORT_BITS'(port);
      #1;
      if (int'(read_drop) != drop_expected[port*NUM_CLASSES+queue_index%NUM_CLASSES]) begin
        fail($sformatf(
             "drop count %0d of port %0d, expected %0d",
             read_drop,
             port,
             drop_expected[port*NUM_CLASSES+queue_index%NUM_CLASSES]
             ));
      end
      for (int kind = 0; kind < PORT_KINDS; kind++) begin
        read_kind = 3'(kind);
        #1;
        if (int'(read_port_statistic) != port_expected[port][kind]) begin
          fail($sformatf(
               "port %0d counter %0d reads %0d, expected %0d",
               port,
               kind,
               read_port_statistic,
               port_expected[port][kind]
               ));
        end
      end
    end
  endtask

  task automatic run();
    int queue_index = $urandom_range(NUM_QUEUES - 1);
    logic [PORT_BITS-1:0] port = PORT_BITS'($urandom_range(NUM_PORTS - 1));
    test_name = {"csr_saturation_", BUILD_NAME};
    foreach (drop_expected[q]) drop_expected[q] = 0;
    foreach (pushout_expected[q]) pushout_expected[q] = 0;
    foreach (port_expected[p, k]) port_expected[p][k] = 0;

    fork
      begin
        repeat (2000) @(posedge clk);
        fail("watchdog after 2000 cycles");
      end
    join_none

    step();
    rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;

    // Count past the top: every counter must stop there
    repeat (COUNT_TOP + 6) begin
      all_events(queue_index);
      step();
    end
    quiet();
    repeat (2) step();
    foreach (drop_expected[q]) begin
      if (q % NUM_CLASSES == queue_index % NUM_CLASSES) drop_expected[q] = COUNT_TOP;
    end
    pushout_expected[queue_index] = COUNT_TOP;
    foreach (port_expected[p, k]) port_expected[p][k] = COUNT_TOP;
    check_all(queue_index);

    // Clear while counting at the top. The event of the clear's own cycle lands after it.
    all_events(queue_index);
    step();
    all_events(queue_index);
    clear_drop = 1'b1;
    clear_pushout = 1'b1;
    clear_port = 1'b1;
    clear_queue = QUEUE_BITS'(queue_index);
    clear_port_index = port;
    clear_kind = 3'd4;
    step();
    clear_drop = 1'b0;
    clear_pushout = 1'b0;
    clear_port = 1'b0;
    repeat (3) begin
      all_events(queue_index);
      step();
    end
    quiet();
    repeat (2) step();
    drop_expected[(queue_index/NUM_CLASSES)*NUM_CLASSES+queue_index%NUM_CLASSES] = 4;
    pushout_expected[queue_index] = 4;
    port_expected[port][4] = 4;
    check_all(queue_index);

    // Back to the top from a cleared counter
    repeat (COUNT_TOP) begin
      all_events(queue_index);
      step();
    end
    quiet();
    repeat (2) step();
    drop_expected[queue_index] = COUNT_TOP;
    pushout_expected[queue_index] = COUNT_TOP;
    port_expected[port][4] = COUNT_TOP;
    check_all(queue_index);

    $display("RESULT %s PASS", test_name);
    $finish;
  endtask

  initial begin
    string build;
    string test;
    rst_n = 1'b1;
    queue_length = '0;
    clear_queue = '0;
    clear_port_index = '0;
    clear_kind = '0;
    read_queue = '0;
    read_port_index = '0;
    read_kind = '0;
    drop_class = '0;
    response_queue = '0;
    quiet();
    #1;
    rst_n = 1'b0;
    if ($value$plusargs(
            "build=%s", build
        ) && build == BUILD_NAME && $value$plusargs(
            "test=%s", test
        ) && test == "saturation") begin
      run();
    end
  end

endmodule
