// Field widths, constants and records of the frame replication and elimination engine.
package mlw_frer_pkg;

  // SIZES
  localparam int unsigned BEAT_BYTES = 8;
  localparam int unsigned BEAT_BITS = 64;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned HISTORY_MIN = 2;
  localparam int unsigned HISTORY_MAX = 32;
  localparam int unsigned HISTORY_LENGTH_W = 6;  // 2 to 32
  localparam int unsigned SHIFT_W = 5;  // history positions 0 to 31
  localparam int unsigned LOST_W = 6;  // lost count of one frame, 0 to 31
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned TICK_W = 10;  // 1,024 cycles a tick
  localparam int unsigned BEAT_RAM_MARGIN = 8;  // beats above NUM_PORTS in a port's beat RAM
  localparam int unsigned FRAME_SLOTS = 4;  // frames listed per port
  localparam int unsigned FRAME_INDEX_W = 2;
  localparam int unsigned KEEP_COUNT_W = 4;  // 0 to 8 bytes
  localparam int unsigned STATISTIC_W = 32;
  localparam int unsigned RAM_COUNTERS = 7;  // every counter but RESETS
  localparam int unsigned RAM_FIELD_W = 3;

  // R-TAG
  localparam logic [7:0] RTAG_TYPE_HIGH = 8'hF1;
  localparam logic [7:0] RTAG_TYPE_LOW = 8'hC1;
  localparam logic [SEQ_W-1:0] RECOVERY_RESET_SEQ = 16'hFFFF;
  localparam logic [7:0] VLAN_TPID_HIGH = 8'h81;  // 0x8100, customer VLAN tag
  localparam logic [7:0] VLAN_TPID_LOW = 8'h00;
  localparam logic [7:0] SERVICE_TPID_HIGH = 8'h88;  // 0x88A8, service VLAN tag
  localparam logic [7:0] SERVICE_TPID_LOW = 8'hA8;

  // REGISTER MAP
  localparam logic [31:0] FRER_ID = 32'h4D4C_5702;
  localparam logic [HISTORY_LENGTH_W-1:0] HISTORY_RESET = 6'd32;

  typedef enum logic [1:0] {
    FUNCTION_PASS = 2'd0,
    FUNCTION_GENERATE = 2'd1,
    FUNCTION_RECOVER = 2'd2,
    FUNCTION_RECOVER_STRIP = 2'd3
  } stream_function_e;

  // What the output packer does to a decided frame
  typedef enum logic [1:0] {
    EDIT_NONE,
    EDIT_INSERT,
    EDIT_STRIP,
    EDIT_DROP
  } edit_e;

  typedef enum logic [3:0] {
    WORD_CONTROL = 4'd0,
    WORD_GEN_SEQ = 4'd1,
    WORD_RECOVERY = 4'd2,
    WORD_PASSED = 4'd3,
    WORD_DISCARDED = 4'd4,
    WORD_OUT_OF_ORDER = 4'd5,
    WORD_ROGUE = 4'd6,
    WORD_LOST = 4'd7,
    WORD_TAGLESS = 4'd8,
    WORD_RESETS = 4'd9,
    WORD_GENERATED = 4'd10
  } stream_word_e;

  // Fields of a stream's counter RAM word
  typedef enum logic [RAM_FIELD_W-1:0] {
    RAM_PASSED,
    RAM_DISCARDED,
    RAM_OUT_OF_ORDER,
    RAM_ROGUE,
    RAM_LOST,
    RAM_TAGLESS,
    RAM_GENERATED
  } ram_field_e;

  typedef struct packed {
    logic [TIMEOUT_W-1:0] timeout;  // ticks, 0: off
    logic [HISTORY_LENGTH_W-1:0] history_length;
    logic take_tagless;  // pass recovering frames without an R-TAG, else discard them
    logic match;  // match recovery, else vector
    stream_function_e stream_function;
  } stream_control_t;

  typedef struct packed {
    logic take_any;
    logic [SEQ_W-1:0] recovered;  // RecovSeqNum
    logic [HISTORY_MAX-1:0] history;
  } recovery_t;

  localparam recovery_t RECOVERY_RESET = '{
      take_any: 1'b1,
      recovered: RECOVERY_RESET_SEQ,
      history: '0
  };

  localparam stream_control_t CONTROL_RESET = '{
      timeout: '0,
      history_length: HISTORY_RESET,
      take_tagless: 1'b0,
      match: 1'b0,
      stream_function: FUNCTION_PASS
  };

  // R-TAG fields of a frame, complete once byte 17 or the last beat is in
  typedef struct packed {
    logic stream_valid;
    logic long_enough;  // 12 bytes or more, room for an R-TAG
    logic has_rtag;
    logic [SEQ_W-1:0] seq;
  } header_t;

  // Outcome of one decision for the statistics
  typedef struct packed {
    logic passed;
    logic discarded;
    logic out_of_order;
    logic rogue;
    logic tagless;
    logic generated;
  } outcome_t;

  // RAM field of a counter register, RESETS excluded
  function automatic ram_field_e ram_field(stream_word_e word);
    return (word == WORD_GENERATED) ? RAM_GENERATED : ram_field_e'(word - WORD_PASSED);
  endfunction

  function automatic logic [STATISTIC_W-1:0] saturating_add(logic [STATISTIC_W-1:0] count,
                                                            logic [LOST_W-1:0] amount);
    logic [STATISTIC_W:0] sum;
    sum = (STATISTIC_W + 1)'(count) + (STATISTIC_W + 1)'(amount);
    return sum[STATISTIC_W] ? '1 : sum[STATISTIC_W-1:0];
  endfunction

  // Bytes of a beat from a thermometer tkeep
  function automatic logic [KEEP_COUNT_W-1:0] keep_bytes(logic [7:0] keep);
    logic [KEEP_COUNT_W-1:0] count;
    count = '0;
    for (int lane = 0; lane < 8; lane++) begin
      count += KEEP_COUNT_W'(keep[lane]);
    end
    return count;
  endfunction

  // Thermometer tkeep of 1 to 8 bytes
  function automatic logic [7:0] keep_mask(logic [KEEP_COUNT_W-1:0] bytes);
    return 8'hFF >> (4'd8 - bytes);
  endfunction

endpackage
