// APB registers and statistics of the scheduled-traffic egress.
module mlw_tas_csr
  import mlw_tas_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned LIST_DEPTH = 64,
    localparam int unsigned INDEX_W = $clog2(LIST_DEPTH),
    localparam int unsigned CLASS_W = $clog2(NUM_CLASSES)
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic psel,
    input logic penable,
    input logic pwrite,
    // verilator lint_off UNUSEDSIGNAL
    // No register uses paddr[1:0].
    input logic [APB_ADDR_W-1:0] paddr,
    // verilator lint_on UNUSEDSIGNAL
    input logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    // CONFIGURATION
    output logic csr_gate_enable,
    output logic csr_preemption_enable,
    output gates_t csr_frame_preemption,
    output interval_t csr_hold_advance,
    output interval_t csr_release_advance,
    output time_ns_t admin_base_time,
    output interval_t admin_cycle_time,
    output logic [LIST_LENGTH_W-1:0] admin_length,
    output time_ns_t oper_base_time,
    output interval_t oper_cycle_time,
    output logic [LIST_LENGTH_W-1:0] oper_length,
    output logic csr_schedule_change_start,

    // LISTS
    output logic csr_lists_gates_write,
    output logic csr_lists_interval_write,
    output logic [INDEX_W-1:0] csr_lists_index,
    output logic [APB_DATA_W-1:0] csr_lists_data,
    input list_entry_t [LIST_DEPTH-1:0] admin_list,
    input list_entry_t [LIST_DEPTH-1:0] oper_list,

    // SCHEDULE STATUS
    input logic schedule_lists_switch,
    input logic schedule_csr_change_pending,
    input logic schedule_csr_change_known,
    input time_ns_t schedule_csr_change_time,
    input logic schedule_csr_oper_valid,
    input logic [INDEX_W-1:0] schedule_csr_entry,
    input logic preempt_hold,

    // STATISTICS EVENTS
    input logic [NUM_CLASSES-1:0] transmit_csr_frame,
    input logic [NUM_CLASSES-1:0] transmit_csr_guard_wait,
    input logic [NUM_CLASSES-1:0] transmit_csr_length_mismatch
);

  localparam int unsigned WORD_W = 5;
  localparam int unsigned KIND_W = 2;
  localparam int unsigned STATISTICS = 3;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4D4C_5401;
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {16'd0, 8'(LIST_DEPTH), 8'(NUM_CLASSES)};
  localparam gates_t CLASS_PRESENT = gates_t'({MAX_CLASSES{1'b1}} >> (MAX_CLASSES - NUM_CLASSES));

  typedef enum logic [2:0] {
    GROUP_NONE,
    GROUP_GLOBAL,
    GROUP_ADMIN_ENTRY,
    GROUP_OPER_ENTRY,
    GROUP_STATISTIC
  } group_e;

  typedef enum logic [WORD_W-1:0] {
    WORD_ID = 5'd0,
    WORD_BUILD = 5'd1,
    WORD_CONTROL = 5'd2,
    WORD_FRAME_PREEMPTION = 5'd3,
    WORD_HOLD_ADVANCE = 5'd4,
    WORD_RELEASE_ADVANCE = 5'd5,
    WORD_CONFIG_CHANGE = 5'd6,
    WORD_STATUS = 5'd7,
    WORD_ADMIN_BASE_LOW = 5'd8,
    WORD_ADMIN_BASE_HIGH = 5'd9,
    WORD_ADMIN_CYCLE = 5'd10,
    WORD_ADMIN_LENGTH = 5'd11,
    WORD_OPER_BASE_LOW = 5'd12,
    WORD_OPER_BASE_HIGH = 5'd13,
    WORD_OPER_CYCLE = 5'd14,
    WORD_OPER_LENGTH = 5'd15,
    WORD_CHANGE_TIME_LOW = 5'd16,
    WORD_CHANGE_TIME_HIGH = 5'd17
  } global_word_e;

  typedef struct packed {
    group_e group;
    logic read_only;
    logic admin;  // admin register or entry, locked while a change is pending
    logic [6:0] index;  // global word, entry or class
    logic word;  // entry word: 0 gates, 1 interval; or statistic kind bit 0
    logic [KIND_W-1:0] kind;
  } decode_t;

  typedef struct packed {
    logic change_pending;
    logic oper_valid;
    logic [INDEX_W-1:0] entry;
    logic hold;
    time_ns_t change_time;
  } status_t;

  // APB PHASES
  logic apb_setup;
  logic write_pending;  // second access cycle of a write that is not refused

  // ADDRESS DECODE
  decode_t setup_decode;

  always_comb begin
    setup_decode = '{
        group: GROUP_NONE,
        read_only: 1'b0,
        admin: 1'b0,
        index: paddr[9:3],
        word: paddr[2],
        kind: paddr[3:2]
    };
    if (paddr[15:7] == '0) begin
      setup_decode.index = 7'(paddr[6:2]);
      case (paddr[6:2])
        WORD_CONTROL, WORD_FRAME_PREEMPTION, WORD_HOLD_ADVANCE, WORD_RELEASE_ADVANCE,
            WORD_CONFIG_CHANGE: begin
          setup_decode.group = GROUP_GLOBAL;
        end
        WORD_ADMIN_BASE_LOW, WORD_ADMIN_BASE_HIGH, WORD_ADMIN_CYCLE, WORD_ADMIN_LENGTH: begin
          setup_decode.group = GROUP_GLOBAL;
          setup_decode.admin = 1'b1;
        end
        WORD_ID, WORD_BUILD, WORD_STATUS, WORD_OPER_BASE_LOW, WORD_OPER_BASE_HIGH,
            WORD_OPER_CYCLE, WORD_OPER_LENGTH, WORD_CHANGE_TIME_LOW, WORD_CHANGE_TIME_HIGH: begin
          setup_decode.group = GROUP_GLOBAL;
          setup_decode.read_only = 1'b1;
        end
        default: setup_decode.group = GROUP_NONE;
      endcase
    end else if (paddr[15:10] == 6'b000001 && 32'(paddr[9:3]) < LIST_DEPTH) begin
      setup_decode.group = GROUP_ADMIN_ENTRY;
      setup_decode.admin = 1'b1;
    end else if (paddr[15:10] == 6'b000010 && 32'(paddr[9:3]) < LIST_DEPTH) begin
      setup_decode.group = GROUP_OPER_ENTRY;
      setup_decode.read_only = 1'b1;
    end else if (paddr[15:7] == 9'b0001_0000_0 && 32'(paddr[6:4]) < NUM_CLASSES &&
                 32'(paddr[3:2]) < STATISTICS) begin
      setup_decode.group = GROUP_STATISTIC;
      setup_decode.index = 7'(paddr[6:4]);
    end
  end

  // SETUP STAGE
  // Clearing gate enable drops the list and the change at the next step, a cycle after the write.
  // Status masks both with gate enable so a read in that cycle already shows them gone.
  logic change_pending;
  logic oper_valid;

  assign change_pending = schedule_csr_change_pending && csr_gate_enable;
  assign oper_valid = schedule_csr_oper_valid && csr_gate_enable;

  decode_t  access_decode;
  status_t  access_status;
  time_ns_t change_time_held;
  time_ns_t change_time_shown;

  assign change_time_shown = schedule_csr_change_known ? schedule_csr_change_time :
      change_time_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_time_held <= '0;
    end else begin
      change_time_held <= change_time_shown;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_decode <= '0;
      access_status <= '0;
    end else if (apb_setup) begin
      access_decode <= setup_decode;
      access_status <= '{
          change_pending: change_pending,
          oper_valid: oper_valid,
          entry: oper_valid ? schedule_csr_entry : '0,
          hold: preempt_hold,
          change_time: change_time_shown
      };
    end
  end

  logic [INDEX_W-1:0] access_entry;
  logic [CLASS_W-1:0] access_class;
  logic change_refused;
  logic access_error;

  assign access_entry = access_decode.index[INDEX_W-1:0];
  assign access_class = access_decode.index[CLASS_W-1:0];
  assign change_refused = access_decode.group == GROUP_GLOBAL &&
      access_decode.index[WORD_W-1:0] == WORD_CONFIG_CHANGE && pwdata[0] &&
      (!csr_gate_enable || change_pending || admin_length == '0 ||
       admin_cycle_time == '0);
  assign access_error = access_decode.group == GROUP_NONE ||
      (pwrite && access_decode.read_only) ||
      (pwrite && access_decode.admin && change_pending) ||
      (pwrite && change_refused);

  // EVENT STAGE
  // Events are registered once, as in the traffic manager's statistics. A read then shows the
  // events of the cycles before its setup cycle, a clear overrides only the previous cycle's
  // event, and an event in the cycle of the clear lands after it.
  logic [NUM_CLASSES-1:0][STATISTICS-1:0] event_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_p1 <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        event_p1[class_index] <= {
          transmit_csr_length_mismatch[class_index],
          transmit_csr_guard_wait[class_index],
          transmit_csr_frame[class_index]
        };
      end
    end
  end

  // STATISTICS
  logic [NUM_CLASSES-1:0][STATISTICS-1:0][APB_DATA_W-1:0] statistic;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    logic [STATISTICS-1:0] clears;

    always_comb begin
      for (int kind = 0; kind < STATISTICS; kind++) begin
        clears[kind] = write_pending && access_decode.group == GROUP_STATISTIC &&
            access_class == CLASS_W'(class_index) && access_decode.kind == KIND_W'(kind);
      end
    end

    for (genvar kind = 0; kind < STATISTICS; kind++) begin : g_kind
      mlw_stat_counter #(
          .WIDTH(APB_DATA_W)
      ) u_counter (
          .clk   (clk),
          .rst_n (rst_n),
          .clear (clears[kind]),
          .amount(event_p1[class_index][kind] && !clears[kind]),
          .count (statistic[class_index][kind])
      );
    end
  end

  // READ MUX
  logic [APB_DATA_W-1:0] global_read_data;
  logic [APB_DATA_W-1:0] read_data;

  always_comb begin
    case (access_decode.index[WORD_W-1:0])
      WORD_ID: global_read_data = ID_VALUE;
      WORD_BUILD: global_read_data = BUILD_VALUE;
      WORD_CONTROL: global_read_data = APB_DATA_W'({csr_preemption_enable, csr_gate_enable});
      WORD_FRAME_PREEMPTION: global_read_data = APB_DATA_W'(csr_frame_preemption);
      WORD_HOLD_ADVANCE: global_read_data = csr_hold_advance;
      WORD_RELEASE_ADVANCE: global_read_data = csr_release_advance;
      WORD_CONFIG_CHANGE: global_read_data = APB_DATA_W'(access_status.change_pending);
      WORD_STATUS: begin
        global_read_data = {
          15'd0, access_status.hold, 8'(access_status.entry), 7'd0, access_status.oper_valid
        };
      end
      WORD_ADMIN_BASE_LOW: global_read_data = admin_base_time[31:0];
      WORD_ADMIN_BASE_HIGH: global_read_data = admin_base_time[63:32];
      WORD_ADMIN_CYCLE: global_read_data = admin_cycle_time;
      WORD_ADMIN_LENGTH: global_read_data = APB_DATA_W'(admin_length);
      WORD_OPER_BASE_LOW: global_read_data = oper_base_time[31:0];
      WORD_OPER_BASE_HIGH: global_read_data = oper_base_time[63:32];
      WORD_OPER_CYCLE: global_read_data = oper_cycle_time;
      WORD_OPER_LENGTH: global_read_data = APB_DATA_W'(oper_length);
      WORD_CHANGE_TIME_LOW: global_read_data = access_status.change_time[31:0];
      WORD_CHANGE_TIME_HIGH: global_read_data = access_status.change_time[63:32];
      default: global_read_data = '0;
    endcase
  end

  function automatic logic [APB_DATA_W-1:0] entry_word(list_entry_t entry, logic word);
    if (word) begin
      return entry.interval;
    end
    return APB_DATA_W'({entry.operation, entry.gates});
  endfunction

  always_comb begin
    case (access_decode.group)
      GROUP_GLOBAL: read_data = global_read_data;
      GROUP_ADMIN_ENTRY: read_data = entry_word(admin_list[access_entry], access_decode.word);
      GROUP_OPER_ENTRY: read_data = entry_word(oper_list[access_entry], access_decode.word);
      GROUP_STATISTIC: begin
        read_data = (access_decode.kind < KIND_W'(STATISTICS)) ?
            statistic[access_class][access_decode.kind] : '0;
      end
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

  // CONFIGURATION WRITES
  logic global_write;
  global_word_e write_word;

  assign global_write = write_pending && access_decode.group == GROUP_GLOBAL;
  assign write_word = global_word_e'(access_decode.index[WORD_W-1:0]);
  assign csr_schedule_change_start = global_write && write_word == WORD_CONFIG_CHANGE && pwdata[0];
  assign csr_lists_gates_write = write_pending && access_decode.group == GROUP_ADMIN_ENTRY &&
      !access_decode.word;
  assign csr_lists_interval_write = write_pending && access_decode.group == GROUP_ADMIN_ENTRY &&
      access_decode.word;
  assign csr_lists_index = access_entry;
  assign csr_lists_data = pwdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_gate_enable <= 1'b0;
      csr_preemption_enable <= 1'b0;
      csr_frame_preemption <= '0;
      csr_hold_advance <= '0;
      csr_release_advance <= '0;
      admin_base_time <= '0;
      admin_cycle_time <= '0;
      admin_length <= '0;
    end else if (global_write) begin
      case (write_word)
        WORD_CONTROL: begin
          csr_gate_enable <= pwdata[0];
          csr_preemption_enable <= pwdata[1];
        end
        WORD_FRAME_PREEMPTION: csr_frame_preemption <= pwdata[MAX_CLASSES-1:0] & CLASS_PRESENT;
        WORD_HOLD_ADVANCE: csr_hold_advance <= pwdata;
        WORD_RELEASE_ADVANCE: csr_release_advance <= pwdata;
        WORD_ADMIN_BASE_LOW: admin_base_time[31:0] <= pwdata;
        WORD_ADMIN_BASE_HIGH: admin_base_time[63:32] <= pwdata;
        WORD_ADMIN_CYCLE: admin_cycle_time <= pwdata;
        WORD_ADMIN_LENGTH: begin
          admin_length <= (pwdata > APB_DATA_W'(LIST_DEPTH)) ? LIST_LENGTH_W'(LIST_DEPTH) :
              pwdata[LIST_LENGTH_W-1:0];
        end
        default: ;
      endcase
    end
  end

  // OPER REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oper_base_time <= '0;
      oper_cycle_time <= '0;
      oper_length <= '0;
    end else if (schedule_lists_switch) begin
      oper_base_time <= admin_base_time;
      oper_cycle_time <= admin_cycle_time;
      oper_length <= admin_length;
    end
  end

endmodule
