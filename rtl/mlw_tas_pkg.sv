// Sizes, fields and records of the scheduled-traffic egress.
package mlw_tas_pkg;

  // LIMITS
  localparam int unsigned MAX_CLASSES = 8;

  // FIELD WIDTHS
  localparam int unsigned TIME_W = 64;
  localparam int unsigned INTERVAL_W = 32;
  localparam int unsigned LENGTH_W = 12;  // tuser frame length, 0 to 4,095
  localparam int unsigned WIRE_W = 16;  // W(L) up to 32,952 ns
  localparam int unsigned OPEN_W = 17;  // open time, saturated
  localparam int unsigned BYTES_W = 13;  // bytes of a frame in progress, saturated
  localparam int unsigned LIST_LENGTH_W = 8;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned BEAT_W = 64;
  localparam int unsigned KEEP_W = 8;

  // WIRE TIME
  localparam int unsigned MIN_FRAME_BYTES = 60;
  localparam int unsigned OVERHEAD_BYTES = 24;  // FCS, preamble and start, inter-frame gap
  localparam logic [OPEN_W-1:0] OPEN_MAX = '1;

  // Change time and realignment, from the starting step to the step that uses the result
  localparam int unsigned REMAINDER_STEPS = 64;

  // A realignment aims at the cycle that holds the time this much later, a little less than the
  // 67 cycles it takes, so entry 0 of that cycle is due when it starts.
  localparam int unsigned REALIGN_LEAD_NS = 1024;

  typedef logic [TIME_W-1:0] time_ns_t;
  typedef logic [INTERVAL_W-1:0] interval_t;
  typedef logic [MAX_CLASSES-1:0] gates_t;
  typedef logic [OPEN_W-1:0] open_t;
  typedef logic [WIRE_W-1:0] wire_t;

  typedef enum logic [1:0] {
    OPERATION_SET_GATES = 2'd0,
    OPERATION_HOLD = 2'd1,
    OPERATION_RELEASE = 2'd2,
    OPERATION_RESERVED = 2'd3
  } operation_e;

  // One gate control list entry
  typedef struct packed {
    gates_t gates;
    operation_e operation;
    interval_t interval;
  } list_entry_t;

  // HELPERS
  function automatic wire_t wire_time(logic [LENGTH_W-1:0] length);
    logic [LENGTH_W-1:0] counted;
    counted = (length < LENGTH_W'(MIN_FRAME_BYTES)) ? LENGTH_W'(MIN_FRAME_BYTES) : length;
    return wire_t'({(WIRE_W - 3)'(counted) + (WIRE_W - 3)'(OVERHEAD_BYTES), 3'b000});
  endfunction

  function automatic open_t saturate_open(logic [TIME_W:0] difference);
    if (difference[TIME_W]) begin
      return '0;
    end else if (difference[TIME_W-1:0] > TIME_W'(OPEN_MAX)) begin
      return OPEN_MAX;
    end
    return difference[OPEN_W-1:0];
  endfunction

  // Saturating sums, where OPEN_MAX stands for 131,071 ns or more
  function automatic open_t open_add(open_t first, open_t second);
    logic [OPEN_W:0] sum;
    sum = (OPEN_W + 1)'(first) + (OPEN_W + 1)'(second);
    return sum[OPEN_W] ? OPEN_MAX : sum[OPEN_W-1:0];
  endfunction

  function automatic open_t open_sum(interval_t interval, open_t open);
    logic [INTERVAL_W:0] sum;
    sum = (INTERVAL_W + 1)'(interval) + (INTERVAL_W + 1)'(open);
    return (sum >= (INTERVAL_W + 1)'(OPEN_MAX)) ? OPEN_MAX : sum[OPEN_W-1:0];
  endfunction

  // Open time after an entry from the run of open entries that follows it in the list. The run
  // counts while it closes before the cycle end (room), and otherwise the rest of the cycle and the
  // first run of the next cycle take its place.
  function automatic open_t open_after(open_t run, interval_t room, open_t first_open);
    open_t room_open;
    room_open = (room >= INTERVAL_W'(OPEN_MAX)) ? OPEN_MAX : room[OPEN_W-1:0];
    return (run < room_open) ? run : open_sum(room, first_open);
  endfunction

endpackage
