// APB configuration, status and statistics registers.
module mlw_csr
  import mlw_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned NUM_CLASSES = 8,
  parameter int unsigned NUM_CELLS = 4096,
  parameter bit EXACT_VICTIM = 1'b0,
  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES
) (
  input logic clk,
  input logic rst_n,

  // APB
  input logic psel,
  input logic penable,
  input logic pwrite,
  // verilator lint_off UNUSEDSIGNAL
  // No register uses paddr[1:0] or the upper half of a written word.
  input logic [APB_ADDR_W-1:0] paddr,
  input logic [APB_DATA_W-1:0] pwdata,
  // verilator lint_on UNUSEDSIGNAL
  output logic [APB_DATA_W-1:0] prdata,
  output logic pready,
  output logic pslverr,

  // CONFIGURATION
  output count_t [NUM_CLASSES-1:0] csr_class_limit,
  output count_t [NUM_QUEUES-1:0] csr_reserve,
  output logic csr_admission_reserve_valid,
  output queue_id_t csr_admission_reserve_queue,
  output count_t csr_admission_reserve_value,
  output logic csr_pushout_enable,
  output quantum_t [NUM_CLASSES-1:0] csr_quantum,

  // STATUS
  input count_t buffer_free_cells,
  input count_t queue_free_entries,
  input count_t admission_csr_held_cells,
  input count_t admission_csr_held_entries,
  input queue_id_t admission_csr_max_queue,
  input count_t admission_csr_max_key,
  input count_t [NUM_QUEUES-1:0] queue_length,

  // STATISTICS EVENTS
  input logic [NUM_PORTS-1:0] ingress_csr_frame,
  input logic [NUM_PORTS-1:0] ingress_csr_error_destination,
  input logic [NUM_PORTS-1:0] ingress_csr_error_length,
  input logic [NUM_PORTS-1:0] ingress_csr_error_keep,
  input logic [NUM_PORTS-1:0] egress_csr_frame,
  input logic admission_csr_drop_valid,
  input class_id_t admission_csr_drop_class,
  input port_map_t admission_csr_drop_copies,
  input logic queue_admission_response_valid,
  input logic queue_admission_response_done,
  input queue_id_t queue_admission_response_queue
);

  localparam int unsigned CLASS_BITS = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;
  localparam int unsigned PORT_BITS = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned QUEUE_BITS = PORT_BITS + CLASS_BITS;
  localparam int unsigned KIND_W = 3;
  localparam int unsigned INDEX_W = 7;  // word address bits 8:2

  // REGISTER MAP
  localparam logic [APB_ADDR_W-1:0] CLASS_LIMIT_BASE = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] QUANTUM_BASE = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] RESERVE_BASE = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] DROP_COUNT_BASE = 16'h0800;
  localparam logic [APB_ADDR_W-1:0] PUSHOUT_COUNT_BASE = 16'h0C00;
  localparam logic [APB_ADDR_W-1:0] WATERMARK_BASE = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] PORT_BASE = 16'h2000;

  // Indices that exist in this build
  localparam logic [MAX_CLASSES-1:0] CLASS_PRESENT =
      {MAX_CLASSES{1'b1}} >> (MAX_CLASSES - NUM_CLASSES);
  localparam logic [MAX_QUEUES-1:0] QUEUE_PRESENT = {MAX_QUEUES{1'b1}} >> (MAX_QUEUES - NUM_QUEUES);
  localparam logic [MAX_PORTS-1:0] PORT_PRESENT = {MAX_PORTS{1'b1}} >> (MAX_PORTS - NUM_PORTS);
  localparam logic [7:0] KIND_PRESENT = 8'h1F;  // RX_FRAMES to ERROR_KEEP

  // RESET VALUES
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4D4C_5701;
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {
    EXACT_VICTIM, 2'b00, COUNT_W'(NUM_CELLS), 8'(NUM_CLASSES), 8'(NUM_PORTS)
  };
  localparam count_t RESERVE_PROTECTED = COUNT_W'(NUM_CELLS / (8 * NUM_PORTS));
  localparam quantum_t QUANTUM_MIN = QUANTUM_W'(MAX_FRAME_BYTES);

  typedef enum logic [3:0] {
    GROUP_NONE,
    GROUP_GLOBAL,
    GROUP_CLASS_LIMIT,
    GROUP_QUANTUM,
    GROUP_RESERVE,
    GROUP_DROP_COUNT,
    GROUP_PUSHOUT_COUNT,
    GROUP_WATERMARK,
    GROUP_PORT
  } group_e;

  typedef enum logic [3:0] {
    WORD_ID = 4'h0,
    WORD_BUILD = 4'h1,
    WORD_CONTROL = 4'h2,
    WORD_FREE_CELLS = 4'h4,
    WORD_FREE_ENTRIES = 4'h5,
    WORD_HELD_CELLS = 4'h6,
    WORD_HELD_ENTRIES = 4'h7,
    WORD_MAX_QUEUE = 4'h8
  } global_word_e;

  typedef struct packed {
    group_e group;
    logic read_only;
    logic [INDEX_W-1:0] index;  // global word, class, queue or {port, kind}
  } decode_t;

  typedef struct packed {
    count_t free_cells;
    count_t free_entries;
    count_t held_cells;
    count_t held_entries;
    queue_id_t max_queue;
    count_t max_key;
  } status_t;

  // APB PHASES
  logic apb_setup;
  logic write_pending;  // second access cycle of a write that is not refused

  // ADDRESS DECODE
  decode_t setup_decode;

  always_comb begin
    setup_decode = '{group: GROUP_NONE, read_only: 1'b0, index: paddr[8:2]};
    if (paddr[15:6] == '0) begin
      case (paddr[5:2])
        WORD_CONTROL: setup_decode.group = GROUP_GLOBAL;
        WORD_ID, WORD_BUILD, WORD_FREE_CELLS, WORD_FREE_ENTRIES, WORD_HELD_CELLS, WORD_HELD_ENTRIES,
            WORD_MAX_QUEUE: begin
          setup_decode.group = GROUP_GLOBAL;
          setup_decode.read_only = 1'b1;
        end
        default: setup_decode.group = GROUP_NONE;
      endcase
    end else if (paddr[15:5] == CLASS_LIMIT_BASE[15:5] && CLASS_PRESENT[paddr[4:2]]) begin
      setup_decode.group = GROUP_CLASS_LIMIT;
    end else if (paddr[15:5] == QUANTUM_BASE[15:5] && CLASS_PRESENT[paddr[4:2]]) begin
      setup_decode.group = GROUP_QUANTUM;
    end else if (paddr[15:9] == RESERVE_BASE[15:9] && QUEUE_PRESENT[paddr[8:2]]) begin
      setup_decode.group = GROUP_RESERVE;
    end else if (paddr[15:9] == DROP_COUNT_BASE[15:9] && QUEUE_PRESENT[paddr[8:2]]) begin
      setup_decode.group = GROUP_DROP_COUNT;
    end else if (paddr[15:9] == PUSHOUT_COUNT_BASE[15:9] && QUEUE_PRESENT[paddr[8:2]]) begin
      setup_decode.group = GROUP_PUSHOUT_COUNT;
    end else if (paddr[15:9] == WATERMARK_BASE[15:9] && QUEUE_PRESENT[paddr[8:2]]) begin
      setup_decode.group = GROUP_WATERMARK;
    end else if (paddr[15:9] == PORT_BASE[15:9] && PORT_PRESENT[paddr[8:5]] &&
                 KIND_PRESENT[paddr[4:2]]) begin
      setup_decode.group = GROUP_PORT;
    end
  end

  // SETUP STAGE
  // The decode and the status inputs are registered at the end of the setup cycle, so a read
  // returns the state of that cycle.
  decode_t access_decode;
  status_t access_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_decode <= '{group: GROUP_NONE, read_only: 1'b0, index: '0};
      access_status <= '0;
    end else if (apb_setup) begin
      access_decode <= setup_decode;
      access_status <= '{
          free_cells: buffer_free_cells,
          free_entries: queue_free_entries,
          held_cells: admission_csr_held_cells,
          held_entries: admission_csr_held_entries,
          max_queue: admission_csr_max_queue,
          max_key: admission_csr_max_key
      };
    end
  end

  logic [CLASS_BITS-1:0] access_class;
  logic [QUEUE_BITS-1:0] access_queue;
  logic [PORT_BITS-1:0] access_port;
  logic [KIND_W-1:0] access_kind;
  logic access_error;

  assign access_class = access_decode.index[CLASS_BITS-1:0];
  assign access_queue = access_decode.index[QUEUE_BITS-1:0];
  assign access_port  = access_decode.index[KIND_W+:PORT_BITS];
  assign access_kind  = access_decode.index[KIND_W-1:0];
  assign access_error = access_decode.group == GROUP_NONE || (pwrite && access_decode.read_only);

  // STATISTICS
  logic [APB_DATA_W-1:0] statistics_drop;
  logic [APB_DATA_W-1:0] statistics_pushout;
  count_t statistics_watermark;
  logic [APB_DATA_W-1:0] statistics_port;

  mlw_csr_statistics #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CLASSES(NUM_CLASSES),
    .STATISTIC_W(APB_DATA_W)
  ) u_statistics (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .ingress_csr_frame             (ingress_csr_frame),
    .egress_csr_frame              (egress_csr_frame),
    .ingress_csr_error_destination (ingress_csr_error_destination),
    .ingress_csr_error_length      (ingress_csr_error_length),
    .ingress_csr_error_keep        (ingress_csr_error_keep),
    .admission_csr_drop_valid      (admission_csr_drop_valid),
    .admission_csr_drop_class      (admission_csr_drop_class),
    .admission_csr_drop_copies     (admission_csr_drop_copies),
    .queue_admission_response_queue(queue_admission_response_queue),
    .queue_admission_response_valid(queue_admission_response_valid),
    .queue_admission_response_done (queue_admission_response_done),
    .queue_length                  (queue_length),
    .clear_drop                    (write_pending && access_decode.group == GROUP_DROP_COUNT),
    .clear_pushout                 (write_pending && access_decode.group == GROUP_PUSHOUT_COUNT),
    .clear_watermark               (write_pending && access_decode.group == GROUP_WATERMARK),
    .clear_port                    (write_pending && access_decode.group == GROUP_PORT),
    .clear_queue                   (access_queue),
    .clear_port_index              (access_port),
    .clear_kind                    (access_kind),
    .read_queue                    (access_queue),
    .read_port_index               (access_port),
    .read_kind                     (access_kind),
    .read_drop                     (statistics_drop),
    .read_pushout                  (statistics_pushout),
    .read_watermark                (statistics_watermark),
    .read_port_statistic           (statistics_port)
  );

  // READ MUX
  logic [APB_DATA_W-1:0] global_read_data;
  logic [APB_DATA_W-1:0] read_data;

  always_comb begin
    case (access_decode.index[3:0])
      WORD_ID: global_read_data = ID_VALUE;
      WORD_BUILD: global_read_data = BUILD_VALUE;
      WORD_CONTROL: global_read_data = APB_DATA_W'(csr_pushout_enable);
      WORD_FREE_CELLS: global_read_data = APB_DATA_W'(access_status.free_cells);
      WORD_FREE_ENTRIES: global_read_data = APB_DATA_W'(access_status.free_entries);
      WORD_HELD_CELLS: global_read_data = APB_DATA_W'(access_status.held_cells);
      WORD_HELD_ENTRIES: global_read_data = APB_DATA_W'(access_status.held_entries);
      WORD_MAX_QUEUE: begin
        global_read_data = {3'b000, access_status.max_key, 9'd0, access_status.max_queue};
      end
      default: global_read_data = '0;
    endcase
  end

  always_comb begin
    case (access_decode.group)
      GROUP_GLOBAL: read_data = global_read_data;
      GROUP_CLASS_LIMIT: read_data = APB_DATA_W'(csr_class_limit[access_class]);
      GROUP_QUANTUM: read_data = APB_DATA_W'(csr_quantum[access_class]);
      GROUP_RESERVE: read_data = APB_DATA_W'(csr_reserve[access_queue]);
      GROUP_DROP_COUNT: read_data = statistics_drop;
      GROUP_PUSHOUT_COUNT: read_data = statistics_pushout;
      GROUP_WATERMARK: read_data = APB_DATA_W'(statistics_watermark);
      GROUP_PORT: read_data = statistics_port;
      default: read_data = '0;
    endcase
  end

  // ACCESS STAGE
  mlw_apb_access #(
      .DATA_W(APB_DATA_W)
  ) u_apb_access (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (1'b1),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .access_setup    (apb_setup),
      .access_error    (access_error),
      .access_read_data(read_data),
      .access_write    (write_pending)
  );

  // CONFIGURATION
  logic control_write;
  logic class_limit_write;
  logic quantum_write;
  logic reserve_write;
  quantum_t quantum_write_value;

  assign control_write = write_pending && access_decode.group == GROUP_GLOBAL &&
      access_decode.index[3:0] == WORD_CONTROL;
  assign class_limit_write = write_pending && access_decode.group == GROUP_CLASS_LIMIT;
  assign quantum_write = write_pending && access_decode.group == GROUP_QUANTUM;
  assign reserve_write = write_pending && access_decode.group == GROUP_RESERVE;
  assign csr_admission_reserve_valid = reserve_write;
  assign csr_admission_reserve_queue = queue_id_t'(access_queue);
  assign csr_admission_reserve_value = pwdata[COUNT_W-1:0];
  assign quantum_write_value = (pwdata[QUANTUM_W-1:0] < QUANTUM_MIN) ? QUANTUM_MIN :
      pwdata[QUANTUM_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_pushout_enable <= 1'b1;
    end else if (control_write) begin
      csr_pushout_enable <= pwdata[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_class_limit <= {NUM_CLASSES{COUNT_W'(NUM_CELLS)}};
      csr_quantum <= {NUM_CLASSES{QUANTUM_MIN}};
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (class_limit_write && access_class == CLASS_BITS'(class_index)) begin
          csr_class_limit[class_index] <= pwdata[COUNT_W-1:0];
        end
        if (quantum_write && access_class == CLASS_BITS'(class_index)) begin
          csr_quantum[class_index] <= quantum_write_value;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        csr_reserve[queue] <= (queue % NUM_CLASSES == NUM_CLASSES - 1) ? RESERVE_PROTECTED : '0;
      end
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (reserve_write && access_queue == QUEUE_BITS'(queue)) begin
          csr_reserve[queue] <= pwdata[COUNT_W-1:0];
        end
      end
    end
  end

endmodule
