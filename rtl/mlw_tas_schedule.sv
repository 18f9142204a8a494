// Gate control list execution against the bridge time, with list change and realignment.
module mlw_tas_schedule
  import mlw_tas_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned LIST_DEPTH = 64,
    localparam int unsigned INDEX_W = $clog2(LIST_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input time_ns_t time_ns,

    // CONFIGURATION
    input logic csr_gate_enable,
    input interval_t csr_hold_advance,
    input interval_t csr_release_advance,
    input logic csr_schedule_change_start,
    input time_ns_t admin_base_time,
    input interval_t admin_cycle_time,
    input logic [LIST_LENGTH_W-1:0] admin_length,
    input list_entry_t admin_first_entry,
    input time_ns_t oper_base_time,
    input interval_t oper_cycle_time,
    input logic [LIST_LENGTH_W-1:0] oper_length,
    input list_entry_t [LIST_DEPTH-1:0] oper_list,

    // OPEN-TIME TABLE
    output logic schedule_table_read,
    output logic [INDEX_W-1:0] schedule_table_index,
    input open_t [NUM_CLASSES-1:0] table_schedule_run,
    input open_t [NUM_CLASSES-1:0] table_schedule_admin_first_open,
    input open_t [NUM_CLASSES-1:0] table_schedule_admin_first_after,
    input interval_t table_schedule_admin_first_room,
    input open_t [NUM_CLASSES-1:0] table_schedule_oper_first_open,
    input open_t [NUM_CLASSES-1:0] table_schedule_oper_first_after,
    input interval_t table_schedule_oper_first_room,

    // LIST CHANGE
    output logic schedule_lists_switch,
    output logic schedule_csr_change_pending,
    output logic schedule_csr_change_known,
    output time_ns_t schedule_csr_change_time,

    // STATUS
    output logic schedule_csr_oper_valid,
    output logic [INDEX_W-1:0] schedule_csr_entry,

    // TO TRANSMISSION SELECTION
    output gates_t schedule_transmit_gates_s3,
    output open_t [NUM_CLASSES-1:0] schedule_transmit_open_s3,
    output logic schedule_transmit_blocked_s3,
    output logic schedule_transmit_hold_close_s3,  // the next gate event is a Set-And-Hold-MAC
    output logic schedule_transmit_hold_s3
);

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    gates_t gates;
    operation_e operation;
    time_ns_t start_time;
    time_ns_t end_time;
    time_ns_t cycle_end;
    interval_t room;  // from the entry end to the cycle end
    open_t [NUM_CLASSES-1:0] after;  // open time that follows the entry, per class
  } running_t;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    gates_t gates;
    operation_e operation;
    time_ns_t start_time;
    time_ns_t cycle_end;
    interval_t interval;
    interval_t space;  // from the entry start to the cycle end
    logic restart;  // entry 0 of a new cycle
    logic last;  // ends at the cycle end
  } lookahead_t;

  // TIME
  time_ns_t time_s1;
  time_ns_t time_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_s1 <= '0;
      time_s2 <= '0;
    end else begin
      time_s1 <= time_ns;
      time_s2 <= time_s1;
    end
  end

  // RUNNING STATE
  logic oper_valid;
  logic change_pending;
  logic change_known;  // change time held, engine free for realignment
  logic realigning;  // waiting for the engine or computing
  logic realign_running;
  logic change_running;
  running_t current;
  running_t following;  // next entry, valid from the third step of the running entry
  logic following_restart;
  logic following_valid;
  lookahead_t prepared;  // first half of the next-entry computation
  logic prepared_valid;
  logic current_fresh;  // the running entry started at the last edge

  // SHARED ENGINE
  // A list change and a realignment take turns. A list change goes first when both ask in one
  // step, and each waits while the other computes.
  logic engine_busy;
  logic engine_done;
  logic engine_done_realign;
  logic engine_start;
  logic engine_cancel;
  logic change_ask;
  logic realign_ask;
  logic grant_change;
  logic grant_realign;
  logic change_ready;
  time_ns_t change_time;
  time_ns_t change_first_end;
  time_ns_t change_first_cycle_end;
  time_ns_t realign_time;
  time_ns_t realign_first_end;
  time_ns_t realign_first_cycle_end;

  // STEP
  logic step_switch;
  logic step_due;
  logic step_behind;  // time stepped back before the running entry
  logic step_realign;
  logic step_advance;
  logic step_realigned;
  logic step_change;

  assign change_ready = change_known || (engine_done && !engine_done_realign && change_running);
  assign step_switch = csr_gate_enable && change_pending && change_ready && time_s1 >= change_time;
  assign step_due = csr_gate_enable && oper_valid && !step_switch && !realigning &&
      following_valid && time_s1 >= current.end_time;
  assign step_behind = csr_gate_enable && oper_valid && !step_switch && !realigning &&
      time_s1 < current.start_time;
  assign step_realign = (step_due && following_restart && time_s1 >= following.cycle_end) ||
      step_behind;
  assign step_advance = step_due && !step_realign;
  assign step_realigned = csr_gate_enable && oper_valid && !step_switch && realigning &&
      engine_done_realign;
  assign step_change = step_switch || step_advance || step_realigned;
  assign schedule_lists_switch = step_switch;

  // ARBITRATION
  assign change_ask = csr_gate_enable && change_pending && !change_ready && !change_running;
  assign realign_ask = csr_gate_enable && !step_switch &&
      (step_realign || (realigning && !realign_running));
  assign grant_change = !engine_busy && change_ask;
  assign grant_realign = !engine_busy && realign_ask && !change_ask;
  assign engine_start = grant_change || grant_realign;
  assign engine_cancel = step_switch || !csr_gate_enable;

  // ENGINE INPUTS
  time_ns_t engine_start_time;
  time_ns_t engine_base_time;
  interval_t engine_cycle_time;
  interval_t engine_first_interval;
  logic engine_single_entry;

  assign engine_start_time = grant_realign ? time_s1 + TIME_W'(REALIGN_LEAD_NS) : time_s1;
  assign engine_base_time = grant_realign ? oper_base_time : admin_base_time;
  assign engine_cycle_time = grant_realign ? oper_cycle_time : admin_cycle_time;
  assign engine_first_interval = grant_realign ? oper_list[0].interval : admin_first_entry.interval;
  assign engine_single_entry = grant_realign ? oper_length == LIST_LENGTH_W'(1) :
      admin_length == LIST_LENGTH_W'(1);

  mlw_tas_remainder u_engine (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .start                  (engine_start),
      .start_realign          (grant_realign),
      .cancel                 (engine_cancel),
      .start_time             (engine_start_time),
      .base_time              (engine_base_time),
      .cycle_time             (engine_cycle_time),
      .first_interval         (engine_first_interval),
      .single_entry           (engine_single_entry),
      .busy                   (engine_busy),
      .done                   (engine_done),
      .done_realign           (engine_done_realign),
      .change_time            (change_time),
      .change_first_end       (change_first_end),
      .change_first_cycle_end (change_first_cycle_end),
      .realign_time           (realign_time),
      .realign_first_end      (realign_first_end),
      .realign_first_cycle_end(realign_first_cycle_end)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_running  <= 1'b0;
      realign_running <= 1'b0;
    end else if (engine_cancel) begin
      change_running  <= 1'b0;
      realign_running <= 1'b0;
    end else begin
      if (grant_change) begin
        change_running <= 1'b1;
      end else if (engine_done) begin
        change_running <= 1'b0;
      end
      if (grant_realign) begin
        realign_running <= 1'b1;
      end else if (engine_done) begin
        realign_running <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oper_valid <= 1'b0;
      change_pending <= 1'b0;
      change_known <= 1'b0;
      realigning <= 1'b0;
    end else if (!csr_gate_enable) begin
      oper_valid <= 1'b0;
      change_pending <= 1'b0;
      change_known <= 1'b0;
      realigning <= 1'b0;
    end else begin
      if (csr_schedule_change_start) begin
        change_pending <= 1'b1;
      end else if (step_switch) begin
        change_pending <= 1'b0;
      end
      if (step_switch || csr_schedule_change_start) begin
        change_known <= 1'b0;
      end else if (change_ready) begin
        change_known <= 1'b1;
      end
      if (step_switch) begin
        oper_valid <= 1'b1;
      end
      if (step_realign) begin
        realigning <= 1'b1;
      end else if (step_switch || step_realigned) begin
        realigning <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current <= '0;
    end else if (step_switch) begin
      current <= '{
          index: '0,
          gates: admin_first_entry.gates,
          operation: admin_first_entry.operation,
          start_time: change_time,
          end_time: change_first_end,
          cycle_end: change_first_cycle_end,
          room: table_schedule_admin_first_room,
          after: table_schedule_admin_first_after
      };
    end else if (step_advance) begin
      current <= following;
    end else if (step_realigned) begin
      current <= '{
          index: '0,
          gates: oper_list[0].gates,
          operation: oper_list[0].operation,
          start_time: realign_time,
          end_time: realign_first_end,
          cycle_end: realign_first_cycle_end,
          room: table_schedule_oper_first_room,
          after: table_schedule_oper_first_after
      };
    end
  end

  // NEXT ENTRY
  // Two cycles after an entry starts: the first finds the entry, its start and its room and reads
  // its row of the open-time table, the second its end and the open time that follows it.
  logic [INDEX_W-1:0] last_index;
  logic current_restarts;
  logic [INDEX_W-1:0] next_index;
  list_entry_t next_entry;
  logic [INTERVAL_W:0] room_left;
  logic next_cut;
  interval_t next_room;

  assign last_index = INDEX_W'(oper_length - LIST_LENGTH_W'(1));
  assign current_restarts = current.index == last_index || current.room == '0;
  assign next_index = current_restarts ? '0 : current.index + INDEX_W'(1);
  assign next_entry = oper_list[next_index];
  assign room_left = {1'b0, prepared.space} - {1'b0, prepared.interval};
  assign next_cut = prepared.last || room_left[INTERVAL_W] || room_left == '0;
  assign next_room = next_cut ? '0 : room_left[INTERVAL_W-1:0];
  assign schedule_table_read = current_fresh;
  assign schedule_table_index = next_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_fresh   <= 1'b0;
      prepared_valid  <= 1'b0;
      following_valid <= 1'b0;
    end else begin
      current_fresh  <= step_change;
      prepared_valid <= current_fresh && !step_change;
      if (step_change) begin
        following_valid <= 1'b0;
      end else if (prepared_valid) begin
        following_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepared <= '0;
    end else if (current_fresh) begin
      prepared <= '{
          index: next_index,
          gates: next_entry.gates,
          operation: next_entry.operation,
          start_time: current_restarts ? current.cycle_end : current.end_time,
          cycle_end:
          current_restarts
          ?
          current.cycle_end + TIME_W'(oper_cycle_time)
          :
          current.cycle_end,
          interval: next_entry.interval,
          space: current_restarts ? oper_cycle_time : current.room,
          restart: current_restarts,
          last: next_index == last_index
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      following <= '0;
      following_restart <= 1'b0;
    end else if (prepared_valid) begin
      following.index <= prepared.index;
      following.gates <= prepared.gates;
      following.operation <= prepared.operation;
      following.start_time <= prepared.start_time;
      following.end_time <= prepared.start_time +
          TIME_W'(next_cut ? prepared.space : prepared.interval);
      following.cycle_end <= prepared.cycle_end;
      following.room <= next_room;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        following.after[class_index] <= open_after(table_schedule_run[class_index], next_room,
                                                   table_schedule_oper_first_open[class_index]);
      end
      following_restart <= prepared.restart;
    end
  end

  // STEP RESULT
  logic lookahead_s2;
  logic known_s2;
  logic blocked_s2;
  logic switch_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookahead_s2 <= 1'b0;
      known_s2 <= 1'b0;
      blocked_s2 <= 1'b0;
      switch_s2 <= 1'b0;
    end else begin
      switch_s2 <= step_switch;
      lookahead_s2 <= following_valid && !step_change;
      known_s2 <= csr_gate_enable && change_pending && change_ready && !step_switch;
      blocked_s2 <= csr_gate_enable && change_pending && !change_ready;
    end
  end

  // OPEN TIME AND HOLD
  // The next event is the running list's next entry, or the new list's first entry when a known
  // change time comes first.
  logic [TIME_W:0] entry_left;
  logic [TIME_W:0] change_left;
  open_t open_entry;
  open_t open_change;
  open_t [NUM_CLASSES-1:0] open_class;
  logic entry_running;
  logic change_first;
  logic next_valid;
  operation_e next_operation;
  logic [TIME_W:0] next_left;
  logic hold_near;
  logic release_near;
  logic hold_state;
  logic hold_next;

  assign entry_left = {1'b0, current.end_time} - {1'b0, time_s2};
  assign change_left = {1'b0, change_time} - {1'b0, time_s2};
  assign open_change = saturate_open(change_left);
  assign open_entry = saturate_open(entry_left);
  assign entry_running = !entry_left[TIME_W] && entry_left[TIME_W-1:0] != '0 && !realigning;

  // Per class, the running list's open time runs on across the entries that follow, and a known
  // change time that comes first hands over to the new list's first run.
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      open_t running_open;
      running_open = oper_valid ? open_add(open_entry, current.after[class_index]) : OPEN_MAX;
      if (known_s2 && open_change <= running_open) begin
        open_class[class_index] =
            open_add(open_change, table_schedule_admin_first_open[class_index]);
      end else begin
        open_class[class_index] = running_open;
      end
    end
  end
  assign change_first = known_s2 && (!oper_valid || current.end_time >= change_time);
  assign next_valid = change_first || lookahead_s2;
  assign next_operation = change_first ? admin_first_entry.operation : following.operation;
  assign next_left = change_first ? change_left : entry_left;
  assign hold_near = next_left[TIME_W] || next_left[TIME_W-1:0] <= TIME_W'(csr_hold_advance);
  assign release_near = next_left[TIME_W] || next_left[TIME_W-1:0] <= TIME_W'(csr_release_advance);

  always_comb begin
    hold_next = hold_state;
    if (!oper_valid) begin
      hold_next = 1'b0;
    end else if (switch_s2) begin
      hold_next = current.operation == OPERATION_HOLD;
    end else if (next_valid && next_operation == OPERATION_HOLD && hold_near) begin
      hold_next = 1'b1;
    end else if (next_valid && next_operation == OPERATION_RELEASE && release_near) begin
      hold_next = 1'b0;
    end else if (current.operation == OPERATION_HOLD) begin
      hold_next = 1'b1;
    end else if (current.operation == OPERATION_RELEASE) begin
      hold_next = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_state <= 1'b0;
    end else begin
      hold_state <= hold_next;
    end
  end

  // STAGE 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      schedule_transmit_gates_s3 <= '1;
      schedule_transmit_open_s3 <= {NUM_CLASSES{OPEN_MAX}};
      schedule_transmit_blocked_s3 <= 1'b0;
      schedule_transmit_hold_close_s3 <= 1'b1;
    end else begin
      schedule_transmit_gates_s3 <= !oper_valid ? '1 : entry_running ? current.gates : '0;
      schedule_transmit_hold_close_s3 <= (!oper_valid && !known_s2) ||
          (next_valid && next_operation == OPERATION_HOLD);
      schedule_transmit_open_s3 <= open_class;
      schedule_transmit_blocked_s3 <= blocked_s2;
    end
  end

  assign schedule_transmit_hold_s3 = hold_state;

  // STATUS
  assign schedule_csr_change_pending = change_pending;
  assign schedule_csr_change_known = change_ready && change_pending;
  assign schedule_csr_change_time = change_time;
  assign schedule_csr_oper_valid = oper_valid;
  assign schedule_csr_entry = oper_valid ? current.index : '0;

endmodule
