// Per-queue and per-port statistics counters and queue length watermarks.
module mlw_csr_statistics
  import mlw_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned NUM_CLASSES = 8,
  parameter int unsigned STATISTIC_W = APB_DATA_W,
  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
  localparam int unsigned CLASS_BITS = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
  localparam int unsigned PORT_BITS = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
  localparam int unsigned QUEUE_BITS = PORT_BITS + CLASS_BITS,
  localparam int unsigned PORT_STATISTICS = 5,
  localparam int unsigned KIND_W = 3
) (
  input logic clk,
  input logic rst_n,

  // EVENTS
  input logic [NUM_PORTS-1:0] ingress_csr_frame,
  input logic [NUM_PORTS-1:0] egress_csr_frame,
  input logic [NUM_PORTS-1:0] ingress_csr_error_destination,
  input logic [NUM_PORTS-1:0] ingress_csr_error_length,
  input logic [NUM_PORTS-1:0] ingress_csr_error_keep,
  input logic admission_csr_drop_valid,
  // verilator lint_off UNUSEDSIGNAL
  // Full-size fields: a smaller build uses only their low bits.
  input class_id_t admission_csr_drop_class,
  input port_map_t admission_csr_drop_copies,
  input queue_id_t queue_admission_response_queue,
  // verilator lint_on UNUSEDSIGNAL
  input logic queue_admission_response_valid,
  input logic queue_admission_response_done,
  input count_t [NUM_QUEUES-1:0] queue_length,

  // CLEAR
  input logic clear_drop,
  input logic clear_pushout,
  input logic clear_watermark,
  input logic clear_port,
  input logic [QUEUE_BITS-1:0] clear_queue,
  input logic [PORT_BITS-1:0] clear_port_index,
  input logic [KIND_W-1:0] clear_kind,

  // READ
  input logic [QUEUE_BITS-1:0] read_queue,
  input logic [PORT_BITS-1:0] read_port_index,
  input logic [KIND_W-1:0] read_kind,
  output logic [STATISTIC_W-1:0] read_drop,
  output logic [STATISTIC_W-1:0] read_pushout,
  output count_t read_watermark,
  output logic [STATISTIC_W-1:0] read_port_statistic
);

  typedef logic [STATISTIC_W-1:0] statistic_t;
  typedef logic [PORT_BITS-1:0] port_index_t;
  typedef logic [CLASS_BITS-1:0] class_index_t;

  function automatic statistic_t saturating_increment(statistic_t value);
    return (&value) ? value : value + STATISTIC_W'(1);
  endfunction

  // EVENT STAGE
  // Events are registered before they reach the counters. A clear therefore overrides only the
  // increment of the previous cycle's event, and an event in the cycle of the clear lands after it.
  logic [NUM_PORTS-1:0][PORT_STATISTICS-1:0] port_event_p1;
  logic [NUM_PORTS-1:0] drop_copies_p1;
  class_index_t drop_class_p1;
  logic pushout_valid_p1;
  port_index_t pushout_port_p1;
  class_index_t pushout_class_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_event_p1 <= '0;
      drop_copies_p1 <= '0;
      pushout_valid_p1 <= 1'b0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_event_p1[port] <= {
          ingress_csr_error_keep[port],
          ingress_csr_error_length[port],
          ingress_csr_error_destination[port],
          egress_csr_frame[port],
          ingress_csr_frame[port]
        };
      end
      drop_copies_p1   <= admission_csr_drop_valid ? admission_csr_drop_copies[NUM_PORTS-1:0] : '0;
      pushout_valid_p1 <= queue_admission_response_valid && queue_admission_response_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_class_p1 <= '0;
      pushout_port_p1 <= '0;
      pushout_class_p1 <= '0;
    end else begin
      if (admission_csr_drop_valid) begin
        drop_class_p1 <= admission_csr_drop_class[CLASS_BITS-1:0];
      end
      if (queue_admission_response_valid) begin
        {pushout_port_p1, pushout_class_p1} <= queue_admission_response_queue[QUEUE_BITS-1:0];
      end
    end
  end

  // CLEAR DECODE
  port_index_t clear_port_id;
  class_index_t clear_class;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] drop_clear;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pushout_clear;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] watermark_clear;
  logic [NUM_PORTS-1:0][PORT_STATISTICS-1:0] port_clear;

  assign {clear_port_id, clear_class} = clear_queue;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        drop_clear[port][class_index] = clear_drop && clear_port_id == port_index_t'(port) &&
            clear_class == class_index_t'(class_index);
        pushout_clear[port][class_index] = clear_pushout &&
            clear_port_id == port_index_t'(port) && clear_class == class_index_t'(class_index);
        watermark_clear[port][class_index] = clear_watermark &&
            clear_port_id == port_index_t'(port) && clear_class == class_index_t'(class_index);
      end
      for (int kind = 0; kind < PORT_STATISTICS; kind++) begin
        port_clear[port][kind] = clear_port && clear_port_index == port_index_t'(port) &&
            clear_kind == KIND_W'(kind);
      end
    end
  end

  // DROP COUNTERS
  // A drop event names one class, so each egress port touches at most one of its queues in a
  // cycle and one incrementer per port serves all of its classes.
  statistic_t drop_count[NUM_PORTS][NUM_CLASSES];
  statistic_t [NUM_PORTS-1:0] drop_next;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      drop_next[port] = saturating_increment(drop_count[port][drop_class_p1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count <= '{default: '0};
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          if (drop_clear[port][class_index]) begin
            drop_count[port][class_index] <= '0;
          end else if (drop_copies_p1[port] && drop_class_p1 == class_index_t'(class_index)) begin
            drop_count[port][class_index] <= drop_next[port];
          end
        end
      end
    end
  end

  // PUSHOUT COUNTERS
  // The queue manager answers at most one pushout per cycle, so one incrementer serves all queues.
  statistic_t pushout_count[NUM_PORTS][NUM_CLASSES];
  statistic_t pushout_next;

  assign pushout_next = saturating_increment(pushout_count[pushout_port_p1][pushout_class_p1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushout_count <= '{default: '0};
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          if (pushout_clear[port][class_index]) begin
            pushout_count[port][class_index] <= '0;
          end else if (pushout_valid_p1 && pushout_port_p1 == port_index_t'(port) &&
                       pushout_class_p1 == class_index_t'(class_index)) begin
            pushout_count[port][class_index] <= pushout_next;
          end
        end
      end
    end
  end

  // WATERMARKS
  // queue_length comes from flops in the queue manager, so it is compared without a stage.
  count_t watermark[NUM_PORTS][NUM_CLASSES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watermark <= '{default: '0};
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          if (watermark_clear[port][class_index] ||
              queue_length[port*NUM_CLASSES+class_index] > watermark[port][class_index]) begin
            watermark[port][class_index] <= queue_length[port*NUM_CLASSES+class_index];
          end
        end
      end
    end
  end

  // PORT COUNTERS
  statistic_t port_count[NUM_PORTS][PORT_STATISTICS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    for (genvar kind = 0; kind < PORT_STATISTICS; kind++) begin : g_kind
      mlw_stat_counter #(
        .WIDTH(STATISTIC_W)
      ) u_counter (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear (port_clear[port][kind]),
        .amount(port_event_p1[port][kind] && !port_clear[port][kind]),
        .count (port_count[port][kind])
      );
    end
  end

  // READ
  port_index_t  read_port_id;
  class_index_t read_class;

  assign {read_port_id, read_class} = read_queue;
  assign read_drop = drop_count[read_port_id][read_class];
  assign read_pushout = pushout_count[read_port_id][read_class];
  assign read_watermark = watermark[read_port_id][read_class];

  always_comb begin
    read_port_statistic = '0;
    for (int kind = 0; kind < PORT_STATISTICS; kind++) begin
      if (read_kind == KIND_W'(kind)) begin
        read_port_statistic = port_count[read_port_index][kind];
      end
    end
  end

endmodule
