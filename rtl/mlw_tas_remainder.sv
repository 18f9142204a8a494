// Cycle start next to a given time by shift-and-subtract remainder, shared by list change and realignment.
module mlw_tas_remainder
  import mlw_tas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REQUEST
    input logic start,
    input logic start_realign,  // floor for a realignment, otherwise ceiling for a list change
    input logic cancel,
    input time_ns_t start_time,
    input time_ns_t base_time,
    input interval_t cycle_time,
    input interval_t first_interval,
    input logic single_entry,

    // STATE
    output logic busy,
    output logic done,
    output logic done_realign,

    // LIST CHANGE RESULT
    output time_ns_t change_time,
    output time_ns_t change_first_end,
    output time_ns_t change_first_cycle_end,

    // REALIGNMENT RESULT
    output time_ns_t realign_time,
    output time_ns_t realign_first_end,
    output time_ns_t realign_first_cycle_end
);

  localparam int unsigned COUNT_W = $clog2(REMAINDER_STEPS + 1);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_DIVIDE,
    STATE_START,
    STATE_FIRST,
    STATE_DONE
  } state_e;

  state_e state;
  logic realign;
  logic [COUNT_W-1:0] steps_left;
  time_ns_t dividend;
  interval_t remainder;
  time_ns_t now_time;
  time_ns_t base;
  interval_t cycle;
  interval_t first_length;  // the first entry's length, cut at the cycle time
  logic base_ahead;  // base time after the start time
  logic base_reached;  // base time at or after the start time
  time_ns_t result_time;

  assign busy = state != STATE_IDLE && state != STATE_DONE;
  assign done = state == STATE_DONE;
  assign done_realign = done && realign;

  // SHIFT AND SUBTRACT
  logic [INTERVAL_W:0] shifted;
  interval_t reduced;

  assign shifted = {remainder, dividend[TIME_W-1]};
  assign reduced = (shifted >= {1'b0, cycle}) ? INTERVAL_W'(shifted - {1'b0, cycle}) :
      shifted[INTERVAL_W-1:0];

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      steps_left <= '0;
      realign <= 1'b0;
    end else if (cancel) begin
      state <= STATE_IDLE;
    end else begin
      case (state)
        STATE_IDLE, STATE_DONE: begin
          if (start) begin
            state <= STATE_DIVIDE;
            steps_left <= COUNT_W'(REMAINDER_STEPS);
            realign <= start_realign;
          end else begin
            state <= STATE_IDLE;
          end
        end
        STATE_DIVIDE: begin
          steps_left <= steps_left - COUNT_W'(1);
          if (steps_left == COUNT_W'(1)) begin
            state <= STATE_START;
          end
        end
        STATE_START: state <= STATE_FIRST;
        STATE_FIRST: state <= STATE_DONE;
        default: state <= STATE_IDLE;
      endcase
    end
  end

  // DATA PATH
  // Before the base time the remainder is taken of the distance back to it, so the lattice of
  // cycles runs on below the base time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dividend <= '0;
      remainder <= '0;
      now_time <= '0;
      base <= '0;
      cycle <= '0;
      first_length <= '0;
      base_ahead <= 1'b0;
      base_reached <= 1'b0;
    end else if (start && !busy) begin
      dividend <= (base_time > start_time) ? base_time - start_time : start_time - base_time;
      remainder <= '0;
      now_time <= start_time;
      base <= base_time;
      cycle <= cycle_time;
      first_length <= (single_entry || first_interval > cycle_time) ? cycle_time : first_interval;
      base_ahead <= base_time > start_time;
      base_reached <= base_time >= start_time;
    end else if (state == STATE_DIVIDE) begin
      dividend  <= {dividend[TIME_W-2:0], 1'b0};
      remainder <= reduced;
    end
  end

  // RESULT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_time <= '0;
    end else if (state == STATE_START) begin
      if (realign) begin
        if (!base_ahead || remainder == '0) begin
          result_time <= now_time - (base_ahead ? '0 : TIME_W'(remainder));
        end else begin
          result_time <= now_time - TIME_W'(cycle - remainder);
        end
      end else if (base_reached) begin
        result_time <= base;
      end else if (remainder == '0) begin
        result_time <= now_time;
      end else begin
        result_time <= now_time + TIME_W'(cycle - remainder);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_time <= '0;
      change_first_end <= '0;
      change_first_cycle_end <= '0;
    end else if (state == STATE_FIRST && !realign) begin
      change_time <= result_time;
      change_first_end <= result_time + TIME_W'(first_length);
      change_first_cycle_end <= result_time + TIME_W'(cycle);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_time <= '0;
      realign_first_end <= '0;
      realign_first_cycle_end <= '0;
    end else if (state == STATE_FIRST && realign) begin
      realign_time <= result_time;
      realign_first_end <= result_time + TIME_W'(first_length);
      realign_first_cycle_end <= result_time + TIME_W'(cycle);
    end
  end

endmodule
