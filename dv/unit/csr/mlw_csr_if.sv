// Testbench signals of the register block, at full-size widths.
interface mlw_csr_if
  import mlw_pkg::*;
(
  input logic clk
);

  // verilator lint_off UNDRIVEN
  // verilator lint_off UNUSEDSIGNAL
  // The test classes drive and read these through a virtual interface.
  logic rst_n;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  // CONFIGURATION
  count_t [MAX_CLASSES-1:0] csr_class_limit;
  count_t [MAX_QUEUES-1:0] csr_reserve;
  logic csr_pushout_enable;
  quantum_t [MAX_CLASSES-1:0] csr_quantum;

  // STATUS
  count_t buffer_free_cells;
  count_t queue_free_entries;
  count_t admission_csr_held_cells;
  count_t admission_csr_held_entries;
  queue_id_t admission_csr_max_queue;
  count_t admission_csr_max_key;
  count_t [MAX_QUEUES-1:0] queue_length;

  // STATISTICS EVENTS
  logic [MAX_PORTS-1:0] ingress_csr_frame;
  logic [MAX_PORTS-1:0] ingress_csr_error_destination;
  logic [MAX_PORTS-1:0] ingress_csr_error_length;
  logic [MAX_PORTS-1:0] ingress_csr_error_keep;
  logic [MAX_PORTS-1:0] egress_csr_frame;
  logic admission_csr_drop_valid;
  class_id_t admission_csr_drop_class;
  port_map_t admission_csr_drop_copies;
  logic queue_admission_response_valid;
  logic queue_admission_response_done;
  queue_id_t queue_admission_response_queue;

  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on UNDRIVEN

  // CYCLE COUNT
  // Stimulus driven just after rising edge N belongs to cycle N.
  longint cycle;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

endinterface
