// Directed unit tests of the scheduled-traffic egress, checked against the rules of its specification.
module mlw_tas_tb;
  import mlw_tas_pkg::*;

  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned LIST_DEPTH = 64;
  localparam int unsigned NUM_MACS = 2;
  localparam int unsigned HISTORY = 1 << 18;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int CHANGE_CYCLES = 67;  // from the CONFIG_CHANGE write to the step that knows X
  localparam int DECISION_LAG = 3;  // schedule step to the start decision

  // REGISTER MAP
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] BUILD = 16'h0004;
  localparam logic [15:0] CONTROL = 16'h0008;
  localparam logic [15:0] FRAME_PREEMPTION = 16'h000C;
  localparam logic [15:0] HOLD_ADVANCE = 16'h0010;
  localparam logic [15:0] RELEASE_ADVANCE = 16'h0014;
  localparam logic [15:0] CONFIG_CHANGE = 16'h0018;
  localparam logic [15:0] STATUS = 16'h001C;
  localparam logic [15:0] ADMIN_BASE_TIME = 16'h0020;
  localparam logic [15:0] ADMIN_CYCLE_TIME = 16'h0028;
  localparam logic [15:0] ADMIN_LIST_LENGTH = 16'h002C;
  localparam logic [15:0] OPER_BASE_TIME = 16'h0030;
  localparam logic [15:0] OPER_CYCLE_TIME = 16'h0038;
  localparam logic [15:0] OPER_LIST_LENGTH = 16'h003C;
  localparam logic [15:0] CONFIG_CHANGE_TIME = 16'h0040;
  localparam logic [15:0] ADMIN_ENTRY = 16'h0400;
  localparam logic [15:0] OPER_ENTRY = 16'h0800;
  localparam logic [15:0] COUNTERS = 16'h1000;
  localparam int unsigned TX_FRAMES = 0;
  localparam int unsigned GUARD_BAND_WAITS = 4;
  localparam int unsigned LENGTH_MISMATCH = 8;

  localparam int unsigned SET_GATES = 0;
  localparam int unsigned HOLD = 1;
  localparam int unsigned RELEASE = 2;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT PORTS
  time_ns_t time_ns;
  logic [NUM_CLASSES-1:0] s_axis_tvalid;
  logic [NUM_CLASSES-1:0] s_axis_tready;
  logic [NUM_CLASSES-1:0][BEAT_W-1:0] s_axis_tdata;
  logic [NUM_CLASSES-1:0][KEEP_W-1:0] s_axis_tkeep;
  logic [NUM_CLASSES-1:0] s_axis_tlast;
  logic [NUM_CLASSES-1:0][LENGTH_W-1:0] s_axis_tuser;
  logic [NUM_MACS-1:0] m_axis_tvalid;
  logic [NUM_MACS-1:0] m_axis_tready;
  logic [NUM_MACS-1:0][BEAT_W-1:0] m_axis_tdata;
  logic [NUM_MACS-1:0][KEEP_W-1:0] m_axis_tkeep;
  logic [NUM_MACS-1:0] m_axis_tlast;
  logic preempt_hold;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  mlw_tas #(
    .NUM_CLASSES(NUM_CLASSES),
    .LIST_DEPTH (LIST_DEPTH)
  ) dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .time_ns                  (time_ns),
    .s_axis_tvalid            (s_axis_tvalid),
    .s_axis_tready            (s_axis_tready),
    .s_axis_tdata             (s_axis_tdata),
    .s_axis_tkeep             (s_axis_tkeep),
    .s_axis_tlast             (s_axis_tlast),
    .s_axis_tuser             (s_axis_tuser),
    .m_axis_express_tvalid    (m_axis_tvalid[0]),
    .m_axis_express_tready    (m_axis_tready[0]),
    .m_axis_express_tdata     (m_axis_tdata[0]),
    .m_axis_express_tkeep     (m_axis_tkeep[0]),
    .m_axis_express_tlast     (m_axis_tlast[0]),
    .m_axis_preemptable_tvalid(m_axis_tvalid[1]),
    .m_axis_preemptable_tready(m_axis_tready[1]),
    .m_axis_preemptable_tdata (m_axis_tdata[1]),
    .m_axis_preemptable_tkeep (m_axis_tkeep[1]),
    .m_axis_preemptable_tlast (m_axis_tlast[1]),
    .preempt_hold             (preempt_hold),
    .psel                     (psel),
    .penable                  (penable),
    .pwrite                   (pwrite),
    .paddr                    (paddr),
    .pwdata                   (pwdata),
    .prdata                   (prdata),
    .pready                   (pready),
    .pslverr                  (pslverr)
  );

  // TEST STATE
  string test_name;
  bit finished = 1'b0;
  int cycle = 0;
  int errors = 0;

  function automatic void fail(string reason);
    $display("RESULT %s FAIL %s (cycle %0d)", test_name, reason, cycle);
    $finish;
  endfunction

  // TIME
  // time_ns of cycle k is time_history[k]. The source adds step_ns each cycle, or 125/8 ns when
  // fraction is set, and a requested jump once.
  longint time_history[HISTORY];
  bit hold_history[HISTORY];
  logic [NUM_CLASSES-1:0] valid_history[HISTORY];
  int unsigned step_ns = 16;
  bit fraction = 1'b0;
  longint fraction_origin;
  int fraction_cycle;
  longint jump_ns = 0;

  function automatic longint time_of(int k);
    if (k < 0) return time_history[0];
    return time_history[k % HISTORY];
  endfunction

  // First cycle at or after from_cycle whose time is at or past t, or -1 before the present.
  function automatic int first_cycle_at(longint t, int from_cycle);
    for (int k = from_cycle; k < cycle; k++) begin
      if (time_of(k) >= t) return k;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    time_history[cycle % HISTORY] = longint'(time_ns);
    hold_history[cycle % HISTORY] = preempt_hold;
    valid_history[cycle % HISTORY] = s_axis_tvalid;
    cycle <= cycle + 1;
    if (jump_ns != 0) begin
      time_ns <= time_ns + time_ns_t'(jump_ns);
      fraction_origin = fraction_origin + jump_ns;
      jump_ns = 0;
    end else if (fraction) begin
      time_ns <= time_ns_t'(fraction_origin + (longint'(cycle + 1 - fraction_cycle) * 125) / 8);
    end else begin
      time_ns <= time_ns + time_ns_t'(step_ns);
    end
  end

  task automatic use_fraction();
    fraction_origin = longint'(time_ns);
    fraction_cycle = cycle;
    fraction = 1'b1;
  endtask

  // SCHEDULE MODEL
  // The steady state of a list from its cycle start rule, valid where entries last well over three
  // cycles and time moves forward.
  typedef struct {
    longint from_time;
    bit has_list;
    int length;
    longint cycle_time;
    longint base;
    int gates[LIST_DEPTH];
    int interval[LIST_DEPTH];
    int operation[LIST_DEPTH];
  } epoch_t;

  epoch_t epochs[$];
  bit model_on = 1'b1;
  int model_from = 0;  // first step checked against the model
  int change_write_cycle = -1000000;
  int change_block_end = -1000000;  // last step that blocks starts
  longint change_time = 0;
  bit change_open = 1'b0;  // a change is pending in the model until its switch

  // A list pinned by a test that steps the time back, where the list in use no longer follows
  // from the time alone
  int epoch_pin = -1;

  function automatic int epoch_for(longint t);
    int found = 0;
    if (epoch_pin >= 0) return epoch_pin;
    for (int index = 0; index < epochs.size(); index++) begin
      if (epochs[index].from_time <= t) found = index;
    end
    return found;
  endfunction

  function automatic void model_state(int epoch_index, longint t, output int gates, output longint
                                      entry_end, output int entry);
    epoch_t e;
    longint start;
    longint offset;
    longint done;
    e = epochs[epoch_index];
    gates = 'hFF;
    entry_end = 64'h7FFF_FFFF_FFFF_FFFF;
    entry = 0;
    if (!e.has_list) return;
    start = e.base + floor_cycles(t - e.base, e.cycle_time) * e.cycle_time;
    offset = t - start;
    done = 0;
    for (int index = 0; index < e.length; index++) begin
      longint stop = done + e.interval[index];
      if (index == e.length - 1 || stop >= e.cycle_time) stop = e.cycle_time;
      if (offset < stop) begin
        gates = e.gates[index];
        entry_end = start + stop;
        entry = index;
        return;
      end
      done = stop;
    end
  endfunction

  // Whole cycles in a signed distance, rounded down, as the lattice runs on before the base time
  function automatic longint floor_cycles(longint distance, longint cycle_time);
    longint whole = distance / cycle_time;
    if (distance < 0 && whole * cycle_time != distance) whole--;
    return whole;
  endfunction

  // Time from t until the gate of class c next closes, walking the entries of the model's lists
  // across entry ends, cycle ends and list changes, and OPEN_UNLIMITED past 131,071 ns.
  localparam longint OPEN_UNLIMITED = 131071;

  function automatic longint open_time(longint t, int c);
    longint at = t;
    while (at - t < OPEN_UNLIMITED) begin
      int epoch_index = epoch_for(at);
      int gates;
      longint entry_end;
      int entry;
      model_state(epoch_index, at, gates, entry_end, entry);
      if (!gates[c]) return at - t;
      if (!epochs[epoch_index].has_list) entry_end = at + OPEN_UNLIMITED;
      if (epoch_pin < 0 && epoch_index + 1 < epochs.size() &&
          epochs[epoch_index + 1].from_time < entry_end) begin
        entry_end = epochs[epoch_index + 1].from_time;
      end
      at = entry_end;
    end
    return OPEN_UNLIMITED;
  endfunction

  function automatic longint wire_ns(int length);
    return longint'(((length < 60 ? 60 : length) + 24) * 8);
  endfunction

  // CONFIGURATION MIRROR
  int frame_preemption = 0;
  bit preemption_enable = 1'b0;

  // SOURCES
  typedef struct {
    int bytes;
    int declared;
    int id;
  } frame_t;

  frame_t source_queue[NUM_CLASSES][$];
  frame_t expected[NUM_CLASSES][$];
  int source_beat[NUM_CLASSES];
  bit source_enable[NUM_CLASSES];
  int next_id[NUM_CLASSES];

  function automatic void push_frame(int class_index, int bytes, int declared);
    frame_t frame;
    frame.bytes = bytes;
    frame.declared = declared;
    frame.id = next_id[class_index];
    next_id[class_index]++;
    source_queue[class_index].push_back(frame);
    expected[class_index].push_back(frame);
  endfunction

  function automatic int beats_of(int bytes);
    return (bytes + 7) / 8;
  endfunction

  function automatic logic [BEAT_W-1:0] beat_data(int class_index, int id, int beat);
    return {8'(class_index), 24'(id), 32'(beat)};
  endfunction

  function automatic logic [KEEP_W-1:0] beat_keep(int bytes, int beat);
    int left = bytes - 8 * beat;
    return (left >= 8) ? 8'hFF : KEEP_W'((1 << left) - 1);
  endfunction

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      automatic bit taken = s_axis_tvalid[c] && s_axis_tready[c];
      if (!rst_n) begin
        s_axis_tvalid[c] <= 1'b0;
      end else begin
        if (taken) begin
          if (s_axis_tlast[c]) begin
            void'(source_queue[c].pop_front());
            source_beat[c] = 0;
          end else begin
            source_beat[c]++;
          end
        end
        if (s_axis_tvalid[c] && !taken) begin
          // a beat on offer stays until it is taken
        end else if (source_queue[c].size() > 0 && (source_beat[c] > 0 || source_enable[c])) begin
          automatic frame_t frame = source_queue[c][0];
          s_axis_tvalid[c] <= 1'b1;
          s_axis_tdata[c] <= beat_data(c, frame.id, source_beat[c]);
          s_axis_tkeep[c] <= beat_keep(frame.bytes, source_beat[c]);
          s_axis_tlast[c] <= source_beat[c] == beats_of(frame.bytes) - 1;
          s_axis_tuser[c] <= LENGTH_W'(frame.declared);
        end else begin
          s_axis_tvalid[c] <= 1'b0;
        end
      end
    end
  end

  // MAC SINKS
  int ready_percent[NUM_MACS];
  int ready_cycle[NUM_MACS];  // when not negative, tready is high in this cycle only
  bit sink_in_frame[NUM_MACS];
  int sink_class[NUM_MACS];
  int sink_beat[NUM_MACS];
  int sent[NUM_CLASSES];
  int mismatched[NUM_CLASSES];
  int start_cycle[NUM_CLASSES][$];  // decision cycle of every start
  int starts_on_mac[NUM_MACS];

  function automatic void check_start(int mac, int c, int decision, frame_t frame);
    int k = decision - DECISION_LAG;
    longint t = time_of(k);
    int gates;
    longint entry_end;
    int entry;
    int epoch_index;
    bit exempt_preemptable;

    if (((frame_preemption >> c) & 1) != mac) begin
      fail($sformatf("class %0d started on MAC %0d", c, mac));
    end
    if (mac == 1 && hold_history[decision % HISTORY]) begin
      fail($sformatf("preemptable class %0d started while preempt_hold was high", c));
    end
    if (k >= change_write_cycle && k <= change_block_end) begin
      fail($sformatf("class %0d started while the change time was computed", c));
    end
    if (!model_on || k < model_from) return;

    epoch_index = epoch_for(t);
    model_state(epoch_index, t, gates, entry_end, entry);
    if (!gates[c]) begin
      fail($sformatf("class %0d started on a closed gate (entry %0d, time %0d)", c, entry, t));
    end
    // A preemptable frame needs no guard band when a Set-And-Hold-MAC entry ends the open time
    exempt_preemptable = mac == 1 && preemption_enable && epochs[epoch_index].has_list &&
        epochs[epoch_index].operation[(entry + 1 < epochs[epoch_index].length &&
        entry_end < epochs[epoch_index].base + ((t - epochs[epoch_index].base) /
        epochs[epoch_index].cycle_time + 1) * epochs[epoch_index].cycle_time) ? entry + 1 : 0] ==
        HOLD;
    if (exempt_preemptable) return;
    if (open_time(t, c) < OPEN_UNLIMITED && wire_ns(frame.declared) > open_time(t, c)) begin
      fail($sformatf("class %0d frame of %0d ns started with %0d ns open", c,
                     wire_ns(frame.declared), open_time(t, c)));
    end
  endfunction

  always @(posedge clk) begin
    for (int m = 0; m < NUM_MACS; m++) begin
      if (!rst_n) begin
        sink_in_frame[m] = 1'b0;
        m_axis_tready[m] <= 1'b0;
      end else begin
        if (m_axis_tvalid[m] && !sink_in_frame[m]) begin
          automatic int c = int'(m_axis_tdata[m][63:56]);
          if (c >= NUM_CLASSES || expected[c].size() == 0) begin
            fail($sformatf("MAC %0d offers an unknown frame %h", m, m_axis_tdata[m]));
          end
          if (int'(m_axis_tdata[m][55:32]) != expected[c][0].id) begin
            fail($sformatf("class %0d frame %0d out of order, %0d expected", c,
                           m_axis_tdata[m][55:32], expected[c][0].id));
          end
          sink_in_frame[m] = 1'b1;
          sink_class[m] = c;
          sink_beat[m] = 0;
          start_cycle[c].push_back(cycle - 1);
          starts_on_mac[m]++;
          check_start(m, c, cycle - 1, expected[c][0]);
        end
        if (m_axis_tvalid[m] && m_axis_tready[m]) begin
          automatic int c = sink_class[m];
          automatic frame_t frame = expected[c][0];
          if (m_axis_tdata[m] !== beat_data(c, frame.id, sink_beat[m]) ||
              m_axis_tkeep[m] !== beat_keep(frame.bytes, sink_beat[m]) ||
              m_axis_tlast[m] !== (sink_beat[m] == beats_of(frame.bytes) - 1)) begin
            fail($sformatf("MAC %0d beat %0d of class %0d frame %0d wrong", m, sink_beat[m], c,
                           frame.id));
          end
          sink_beat[m]++;
          if (m_axis_tlast[m]) begin
            sink_in_frame[m] = 1'b0;
            sent[c]++;
            if (frame.bytes != frame.declared) mismatched[c]++;
            void'(expected[c].pop_front());
          end
        end
        if (ready_cycle[m] >= 0) begin
          m_axis_tready[m] <= cycle + 1 == ready_cycle[m];
        end else begin
          m_axis_tready[m] <= ($urandom_range(99) < ready_percent[m]);
        end
      end
    end
  end

  // Every beat is offered until taken, and a MAC is never offered two frames at once
  always @(posedge clk) begin
    if (rst_n) begin
      for (int m = 0; m < NUM_MACS; m++) begin
        if (m_axis_tvalid[m] && m_axis_tready[m] && m_axis_tlast[m] && m_axis_tvalid[1-m] &&
            m_axis_tdata[m][63:56] == m_axis_tdata[1-m][63:56] && sink_in_frame[1-m] &&
            sink_class[1-m] == sink_class[m]) begin
          fail("one class on both MACs");
        end
      end
    end
  end

  // APB
  // Driven and sampled at the falling edge, so the block's flops never race the testbench
  // One process runs every transfer and the tests wait for it in the same time step. The transfer
  // is then expanded once instead of at every call, which keeps the C++ of the tests small enough
  // to compile quickly.
  bit apb_request_write;
  logic [15:0] apb_request_address;
  logic [31:0] apb_request_data;
  logic [31:0] apb_answer_data;
  bit apb_answer_error;
  int apb_answer_done;
  int apb_requests = 0;
  int apb_completions = 0;

  initial begin
    forever begin
      wait (apb_requests != apb_completions);
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = apb_request_write;
      paddr = apb_request_address;
      pwdata = apb_request_data;
      @(negedge clk);
      penable = 1'b1;
      @(negedge clk);
      while (!pready) @(negedge clk);
      apb_answer_data = prdata;
      apb_answer_error = pslverr;
      apb_answer_done = cycle;
      @(posedge clk);
      #1;
      psel = 1'b0;
      penable = 1'b0;
      apb_completions++;
    end
  end

  task automatic apb_access(input bit write, input logic [15:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output bit error, output int done);
    apb_request_write = write;
    apb_request_address = address;
    apb_request_data = data;
    apb_requests++;
    wait (apb_completions == apb_requests);
    read_data = apb_answer_data;
    error = apb_answer_error;
    done = apb_answer_done;
  endtask

  task automatic write_register(logic [15:0] address, logic [31:0] data, bit expect_error = 1'b0);
    logic [31:0] unused;
    bit error;
    int done;
    apb_access(1'b1, address, data, unused, error, done);
    if (error != expect_error) begin
      fail($sformatf("write of %h to %h: error %0d, %0d expected", data, address, error,
                     expect_error));
    end
  endtask

  task automatic read_register(logic [15:0] address, output logic [31:0] data, input bit
                               expect_error = 1'b0);
    bit error;
    int done;
    apb_access(1'b0, address, '0, data, error, done);
    if (error != expect_error) begin
      fail($sformatf("read of %h: error %0d, %0d expected", address, error, expect_error));
    end
  endtask

  task automatic expect_register(logic [15:0] address, logic [31:0] value);
    logic [31:0] data;
    read_register(address, data);
    if (data !== value) fail($sformatf("register %h reads %h, %h expected", address, data, value));
  endtask

  task automatic set_control(bit gate_enable, bit preempt);
    logic [31:0] unused;
    bit error;
    int done;
    preemption_enable = preempt;
    apb_access(1'b1, CONTROL, {30'd0, preempt, gate_enable}, unused, error, done);
    if (error) fail("CONTROL write refused");
    if (!gate_enable) begin
      epochs.push_back('{from_time: time_of(done), has_list: 1'b0, length: 0, cycle_time: 1,
                         base: 0, gates: '{default: 0}, interval: '{default: 0},
                         operation: '{default: 0}});
      if (change_block_end > done) change_block_end = done;
      change_open = 1'b0;
    end
  endtask

  task automatic set_preemptable(int classes);
    frame_preemption = classes;
    write_register(FRAME_PREEMPTION, 32'(classes));
  endtask

  // Writes the admin list and starts the change. Returns the change time from the rule of the
  // specification and adds the list to the model from that time.
  task automatic change_list(int length, int gates[], int operation[], int interval[],
                             longint base, longint cycle_time, output longint change_at);
    logic [31:0] unused;
    bit error;
    int done;
    longint start;
    epoch_t e;

    write_register(ADMIN_BASE_TIME, base[31:0]);
    write_register(ADMIN_BASE_TIME + 4, base[63:32]);
    write_register(ADMIN_CYCLE_TIME, 32'(cycle_time));
    write_register(ADMIN_LIST_LENGTH, 32'(length));
    for (int index = 0; index < length; index++) begin
      write_register(ADMIN_ENTRY + 16'(8 * index), 32'((operation[index] << 8) | gates[index]));
      write_register(ADMIN_ENTRY + 16'(8 * index + 4), 32'(interval[index]));
    end
    apb_access(1'b1, CONFIG_CHANGE, 32'd1, unused, error, done);
    if (error) fail("CONFIG_CHANGE refused");
    @(posedge clk);

    start = time_of(done);
    if (base >= start) begin
      change_at = base;
    end else if ((start - base) % cycle_time == 0) begin
      change_at = start;
    end else begin
      change_at = start + cycle_time - (start - base) % cycle_time;
    end
    change_write_cycle = done;
    change_block_end = done + CHANGE_CYCLES - 1;
    change_time = change_at;
    change_open = 1'b1;
    e.from_time = change_at;
    e.has_list = 1'b1;
    e.length = length;
    e.cycle_time = cycle_time;
    e.base = change_at;
    for (int index = 0; index < length; index++) begin
      e.gates[index] = gates[index];
      e.interval[index] = interval[index];
      e.operation[index] = operation[index];
    end
    epochs.push_back(e);
  endtask

  // Waits for the switch and checks CONFIG_CHANGE_TIME and the oper registers
  task automatic wait_switch(longint change_at, int length, longint cycle_time);
    logic [31:0] data;
    wait_cycles(CHANGE_CYCLES + 2);
    read_register(CONFIG_CHANGE_TIME, data);
    if (data !== change_at[31:0]) fail($sformatf("CONFIG_CHANGE_TIME %h, %h expected", data,
                                                 change_at[31:0]));
    expect_register(CONFIG_CHANGE_TIME + 4, change_at[63:32]);
    while (longint'(time_ns) < change_at + 64) @(posedge clk);
    wait_cycles(4);
    expect_register(CONFIG_CHANGE, 32'd0);
    expect_register(OPER_LIST_LENGTH, 32'(length));
    expect_register(OPER_CYCLE_TIME, 32'(cycle_time));
    change_open = 1'b0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_block();
    rst_n <= 1'b0;
    wait_cycles(3);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      source_queue[c].delete();
      expected[c].delete();
      source_beat[c] = 0;
    end
    rst_n <= 1'b1;
    wait_cycles(3);
  endtask

  // Decision cycle of the first start of class c at or after cycle from, or -1
  function automatic int first_start(int c, int from);
    foreach (start_cycle[c][index]) begin
      if (start_cycle[c][index] >= from) return start_cycle[c][index];
    end
    return -1;
  endfunction

  task automatic expect_first_start(int c, longint event_time, int from, string what);
    int k = first_cycle_at(event_time, from);
    int seen = first_start(c, from);
    if (k < 0) fail($sformatf("%s: time %0d not reached", what, event_time));
    if (seen != k + DECISION_LAG) begin
      fail($sformatf("%s: class %0d started at cycle %0d, %0d expected", what, c, seen,
                     k + DECISION_LAG));
    end
  endtask

  task automatic expect_counter(int c, int offset, int value);
    expect_register(COUNTERS + 16'(16 * c + offset), 32'(value));
  endtask

  task automatic drain(int limit);
    int idle = 0;
    for (int c = 0; c < NUM_CLASSES; c++) source_enable[c] = 1'b1;
    for (int count = 0; count < limit && idle < 50; count++) begin
      bit busy = 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) busy |= expected[c].size() > 0;
      idle = busy ? 0 : idle + 1;
      @(posedge clk);
    end
  endtask

  task automatic check_all_sent();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (expected[c].size() != 0) begin
        fail($sformatf("class %0d still has %0d frames", c, expected[c].size()));
      end
    end
  endtask

  task automatic check_counters();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      expect_counter(c, TX_FRAMES, sent[c]);
      expect_counter(c, LENGTH_MISMATCH, mismatched[c]);
    end
  endtask

  function automatic void fill(int c, int count, int low, int high);
    for (int index = 0; index < count; index++) begin
      int bytes = $urandom_range(high, low);
      push_frame(c, bytes, bytes);
    end
  endfunction

  // TESTS
  task automatic two_entry_list();
    int gates[] = '{'h01, 'h02};
    int operation[] = '{SET_GATES, SET_GATES};
    int interval[] = '{6000, 6000};
    longint change_at;
    longint base;
    int from;

    use_fraction();
    set_control(1'b1, 1'b0);
    base = longint'(time_ns) + 20000;
    change_list(2, gates, operation, interval, base, 12000, change_at);
    for (int c = 0; c < 2; c++) begin
      fill(c, 250, 64, 300);
      source_enable[c] = 1'b1;
    end
    wait_switch(change_at, 2, 12000);
    from = cycle;
    wait_cycles(12 * 12000 / 16);

    // The first start of each gate opening comes three cycles after the step that opens it
    for (int turn = 1; turn < 8; turn++) begin
      longint cycle_start = change_at + 12000 * turn;
      expect_first_start(0, cycle_start, first_cycle_at(cycle_start - 6000, from), "class 0 opens");
      expect_first_start(1, cycle_start + 6000, first_cycle_at(cycle_start, from),
                         "class 1 opens");
    end
    for (int c = 0; c < 2; c++) source_enable[c] = 1'b0;
    set_control(1'b0, 1'b0);
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  task automatic guard_band();
    // Entry 1 is open for exactly W(500). A 501-byte frame overruns the close by 8 ns.
    int gates[] = '{'h00, 'h03};
    int operation[] = '{SET_GATES, SET_GATES};
    int interval[] = '{4000, int'(wire_ns(500))};
    longint change_at;
    longint base;
    longint opens;
    int from;

    set_control(1'b1, 1'b0);
    base = (longint'(time_ns) / 16) * 16 + 16000;
    change_list(2, gates, operation, interval, base, 4000 + wire_ns(500), change_at);
    wait_switch(change_at, 2, 4000 + wire_ns(500));
    push_frame(0, 501, 501);
    push_frame(1, 500, 500);
    source_enable[0] = 1'b1;
    source_enable[1] = 1'b1;
    from = cycle;
    opens = change_at + 4000;
    while (opens < longint'(time_ns) + 64) opens += 4000 + wire_ns(500);
    while (longint'(time_ns) < opens + 3 * (4000 + wire_ns(500))) @(posedge clk);

    if (time_of(first_cycle_at(opens, from)) != opens) fail("time not aligned to the entry start");
    expect_first_start(1, opens, from, "frame that fits exactly");
    if (sent[0] != 0 || start_cycle[0].size() != 0) fail("frame overrunning by 8 ns was sent");
    expect_counter(0, GUARD_BAND_WAITS, 1);
    expect_counter(1, GUARD_BAND_WAITS, 0);

    // Without gating the held frame goes
    set_control(1'b0, 1'b0);
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  task automatic last_entry_held();
    int gates[] = '{'h01, 'h02, 'h04};
    int operation[] = '{SET_GATES, SET_GATES, SET_GATES};
    int interval[] = '{2000, 2000, 2000};
    int cut_gates[] = '{'h01, 'h02, 'h04, 'h08};
    int cut_operation[] = '{SET_GATES, SET_GATES, SET_GATES, SET_GATES};
    int cut_interval[] = '{3000, 3000, 3000, 3000};
    longint change_at;
    longint late_start = 0;
    logic [31:0] data;

    set_control(1'b1, 1'b0);
    change_list(3, gates, operation, interval, longint'(time_ns) + 10000, 20000, change_at);
    wait_switch(change_at, 3, 20000);
    fill(2, 1200, 64, 64);
    source_enable[2] = 1'b1;
    while (longint'(time_ns) < change_at + 20000 + 10000) @(posedge clk);
    read_register(STATUS, data);
    if (data[15:8] != 2 || !data[0]) fail($sformatf("STATUS %h in the held last entry", data));
    while (longint'(time_ns) < change_at + 3 * 20000) @(posedge clk);

    // The wire time started for class 2 in one cycle fills the held entry, 4 to 20 us
    foreach (start_cycle[2][index]) begin
      longint t = time_of(start_cycle[2][index] - DECISION_LAG);
      if (t >= change_at + 20000 && t < change_at + 40000) late_start += wire_ns(64);
    end
    if (late_start < 16000 - 2 * wire_ns(64)) begin
      fail($sformatf("class 2 started %0d ns of wire time in the held entry", late_start));
    end

    // Entries past the cycle time are cut, so class 3 never opens
    fill(3, 20, 64, 64);
    source_enable[3] = 1'b1;
    change_list(4, cut_gates, cut_operation, cut_interval, change_at + 5 * 20000, 7000,
                change_at);
    wait_switch(change_at, 4, 7000);
    while (longint'(time_ns) < change_at + 4 * 7000) @(posedge clk);
    foreach (start_cycle[3][index]) begin
      if (time_of(start_cycle[3][index] - DECISION_LAG) >= change_at) fail("cut entry ran");
    end
    source_enable[2] = 1'b0;
    set_control(1'b0, 1'b0);
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  task automatic change_future();
    int gates[] = '{'h10, 'h20};
    int operation[] = '{SET_GATES, SET_GATES};
    int interval[] = '{5000, 5000};
    longint change_at;
    longint base;
    int from;
    logic [31:0] data;

    set_control(1'b1, 1'b0);
    fill(4, 300, 64, 200);
    fill(5, 300, 64, 200);
    source_enable[4] = 1'b1;
    source_enable[5] = 1'b1;
    base = longint'(time_ns) + 40000;
    from = cycle;
    change_list(2, gates, operation, interval, base, 10000, change_at);
    if (change_at != base) fail("base in the future is not the change time");
    read_register(CONFIG_CHANGE, data);
    if (data != 1) fail("CONFIG_CHANGE does not read pending");
    write_register(ADMIN_CYCLE_TIME, 32'd5, 1'b1);
    write_register(ADMIN_ENTRY, 32'd5, 1'b1);
    write_register(CONFIG_CHANGE, 32'd1, 1'b1);
    wait_switch(change_at, 2, 10000);
    expect_register(OPER_BASE_TIME, base[31:0]);
    expect_register(OPER_BASE_TIME + 4, base[63:32]);
    expect_register(OPER_ENTRY, 32'h10);
    expect_register(OPER_ENTRY + 12, 32'd5000);
    while (longint'(time_ns) < change_at + 30000) @(posedge clk);
    expect_first_start(5, change_at + 5000, first_cycle_at(change_at, from), "class 5 opens");
    expect_first_start(4, change_at + 10000, first_cycle_at(change_at + 5000, from),
                       "class 4 opens again");
    source_enable[4] = 1'b0;
    source_enable[5] = 1'b0;
    set_control(1'b0, 1'b0);
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  task automatic change_past();
    int gates[] = '{'h01, 'h02};
    int operation[] = '{SET_GATES, SET_GATES};
    int interval[] = '{7000, 7000};
    int new_gates[] = '{'h04, 'h01, 'h02};
    int new_operation[] = '{SET_GATES, SET_GATES, SET_GATES};
    int new_interval[] = '{3000, 3000, 3000};
    longint change_at;
    longint first_change;
    int from;

    set_control(1'b1, 1'b0);
    change_list(2, gates, operation, interval, longint'(time_ns) + 8000, 14000, first_change);
    wait_switch(first_change, 2, 14000);
    for (int c = 0; c < 3; c++) begin
      fill(c, 250, 64, 128);
      source_enable[c] = 1'b1;
    end
    while (longint'(time_ns) < first_change + 2 * 14000 + 2000) @(posedge clk);

    // Base several cycles back. The change cuts the running cycle at X.
    from = cycle;
    change_list(3, new_gates, new_operation, new_interval, first_change - 5 * 9000 + 1234, 9000,
                change_at);
    if ((change_at - (first_change - 5 * 9000 + 1234)) % 9000 != 0) fail("change time off cycle");
    wait_switch(change_at, 3, 9000);
    while (longint'(time_ns) < change_at + 20000) @(posedge clk);
    expect_first_start(2, change_at, from, "class 2 opens at the change");
    expect_first_start(0, change_at + 3000, first_cycle_at(change_at, from), "class 0 in new list");
    for (int c = 0; c < 3; c++) source_enable[c] = 1'b0;
    set_control(1'b0, 1'b0);
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  task automatic preemption();
    int gates[] = '{'hFF, 'hF0, 'hFF};
    int operation[] = '{SET_GATES, HOLD, RELEASE};
    int interval[] = '{6000, 3000, 3000};
    longint change_at;
    int from;

    set_preemptable('h0F);
    set_control(1'b1, 1'b1);
    write_register(HOLD_ADVANCE, 32'd1000);
    write_register(RELEASE_ADVANCE, 32'd500);
    ready_percent[0] = 70;
    ready_percent[1] = 60;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      fill(c, 60, 64, 600);
      source_enable[c] = 1'b1;
    end
    change_list(3, gates, operation, interval, longint'(time_ns) + 10000, 12000, change_at);
    wait_switch(change_at, 3, 12000);
    from = cycle;
    while (longint'(time_ns) < change_at + 5 * 12000) @(posedge clk);

    // Hold rises HOLD_ADVANCE before the hold entry and falls RELEASE_ADVANCE before the release
    for (int turn = 1; turn < 4; turn++) begin
      longint cycle_start = change_at + 12000 * turn;
      int rise = first_cycle_at(cycle_start + 6000 - 1000, from) + DECISION_LAG;
      int fall = first_cycle_at(cycle_start + 9000 - 500, from) + DECISION_LAG;
      if (hold_history[(rise - 1) % HISTORY] || !hold_history[rise % HISTORY]) begin
        fail($sformatf("preempt_hold does not rise at cycle %0d", rise));
      end
      if (!hold_history[(fall - 1) % HISTORY] || hold_history[fall % HISTORY]) begin
        fail($sformatf("preempt_hold does not fall at cycle %0d", fall));
      end
    end
    if (starts_on_mac[0] == 0 || starts_on_mac[1] == 0) fail("a MAC sent nothing");
    for (int c = 0; c < NUM_CLASSES; c++) source_enable[c] = 1'b0;
    set_control(1'b0, 1'b0);
    if (preempt_hold) fail("preempt_hold high without preemption");
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  task automatic time_steps();
    int gates[] = '{'h01, 'h02};
    int operation[] = '{SET_GATES, SET_GATES};
    int interval[] = '{5000, 5000};
    longint change_at;
    longint entry_end;
    longint realigned;
    int from;
    int jumped;

    set_control(1'b1, 1'b0);
    change_list(2, gates, operation, interval, longint'(time_ns) + 8000, 10000, change_at);
    wait_switch(change_at, 2, 10000);
    fill(0, 900, 64, 64);
    fill(1, 900, 64, 64);
    source_enable[0] = 1'b1;
    source_enable[1] = 1'b1;

    // Backwards inside entry 1: it runs until time passes its end again
    while (longint'(time_ns) < change_at + 20000 + 7000) @(posedge clk);
    model_on = 1'b0;
    entry_end = change_at + 30000;
    jump_ns = -1000;
    @(posedge clk);
    from = cycle;
    while (longint'(time_ns) < entry_end + 2000) @(posedge clk);
    expect_first_start(0, entry_end, from, "entry held after a step back");
    if (first_start(0, from) < first_cycle_at(entry_end, from)) fail("class 0 opened early");

    // Forwards past a whole cycle from the last entry: realignment to the base time. Class 1 stops
    // first, so no wire time is owed at the jump.
    while (longint'(time_ns) < entry_end + 1000) @(posedge clk);
    source_enable[1] = 1'b0;
    while (longint'(time_ns) < entry_end + 5000 + 2000) @(posedge clk);
    jump_ns = 55500;
    wait_cycles(100);
    jumped = from;
    while (time_of(jumped) - time_of(jumped - 1) < 50000) jumped++;
    // Entry 0 of the cycle holding the new time starts at the step that ends the realignment
    realigned = change_at + ((time_of(jumped) + REALIGN_LEAD_NS - change_at) / 10000) * 10000;
    while (longint'(time_ns) < realigned + 13000) @(posedge clk);
    begin
      int k = jumped + CHANGE_CYCLES;
      if (time_of(k) >= realigned + 5000) k = first_cycle_at(realigned + 10000, k);
      if (first_start(0, jumped) != k + DECISION_LAG) begin
        fail($sformatf("class 0 after realignment at %0d, %0d expected", first_start(0, jumped),
                       k + DECISION_LAG));
      end
      foreach (start_cycle[1][index]) begin
        int decision = start_cycle[1][index];
        if (decision - DECISION_LAG >= jumped && decision - DECISION_LAG < jumped + CHANGE_CYCLES)
          fail("class 1 started during realignment");
      end
    end
    for (int c = 0; c < 2; c++) source_enable[c] = 1'b0;
    set_control(1'b0, 1'b0);
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  task automatic wrong_lengths();
    int declared[] = '{0, 100, 2000, 64, 4095, 1, 60, 9};
    int actual[] = '{64, 64, 9, 64, 70, 8, 60, 9};
    ready_percent[1] = 50;
    set_preemptable('hAA);
    for (int round = 0; round < 4; round++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        push_frame(c, actual[(c + round) % 8], declared[(c + round) % 8]);
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) source_enable[c] = 1'b1;
    drain(150000);
    check_all_sent();
    check_counters();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (mismatched[c] == 0) fail($sformatf("class %0d had no wrong length", c));
    end
  endtask

  task automatic one_beat_frames();
    set_preemptable('h33);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int index = 0; index < 60; index++) begin
        int bytes = $urandom_range(8, 1);
        push_frame(c, bytes, bytes);
      end
      source_enable[c] = 1'b1;
    end
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  task automatic backpressure();
    int gates[] = '{'hF1, 'hF2, 'hF4};
    int operation[] = '{SET_GATES, SET_GATES, SET_GATES};
    int interval[] = '{4000, 4000, 4000};
    longint change_at;

    ready_percent[0] = 25;
    ready_percent[1] = 35;
    set_preemptable('hC3);
    set_control(1'b1, 1'b0);
    change_list(3, gates, operation, interval, longint'(time_ns) + 8000, 12000, change_at);
    wait_switch(change_at, 3, 12000);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      fill(c, 40, 1, 400);
      source_enable[c] = 1'b1;
    end
    while (longint'(time_ns) < change_at + 20 * 12000) @(posedge clk);
    for (int c = 0; c < NUM_CLASSES; c++) source_enable[c] = 1'b0;
    set_control(1'b0, 1'b0);
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  task automatic registers();
    logic [31:0] data;
    int gates[] = '{'h01};
    int operation[] = '{HOLD};
    int interval[] = '{100};
    longint change_at;

    expect_register(ID, 32'h4D4C_5401);
    expect_register(BUILD, {16'd0, 8'(LIST_DEPTH), 8'(NUM_CLASSES)});
    expect_register(CONTROL, 32'd0);
    expect_register(STATUS, 32'd0);
    write_register(ID, 32'd1, 1'b1);
    write_register(STATUS, 32'd1, 1'b1);
    write_register(OPER_ENTRY, 32'd1, 1'b1);
    read_register(16'h0048, data, 1'b1);
    read_register(16'h0600, data, 1'b1);
    read_register(COUNTERS + 16'd12, data, 1'b1);
    read_register(COUNTERS + 16'd128, data, 1'b1);
    write_register(ADMIN_LIST_LENGTH, 32'd1000);
    expect_register(ADMIN_LIST_LENGTH, 32'(LIST_DEPTH));
    write_register(ADMIN_ENTRY + 16'd8 * 16'(LIST_DEPTH - 1), 32'h3FF);
    expect_register(ADMIN_ENTRY + 16'd8 * 16'(LIST_DEPTH - 1), 32'h3FF);
    write_register(FRAME_PREEMPTION, 32'hFFFF);
    expect_register(FRAME_PREEMPTION, 32'hFF);
    write_register(FRAME_PREEMPTION, 32'h0);
    write_register(HOLD_ADVANCE, 32'h1234_5678);
    expect_register(HOLD_ADVANCE, 32'h1234_5678);
    write_register(RELEASE_ADVANCE, 32'h8765_4321);
    expect_register(RELEASE_ADVANCE, 32'h8765_4321);
    write_register(RELEASE_ADVANCE, 32'h0);
    write_register(HOLD_ADVANCE, 32'h0);

    // CONFIG_CHANGE refusals
    write_register(CONFIG_CHANGE, 32'd1, 1'b1);
    set_control(1'b1, 1'b1);
    write_register(ADMIN_LIST_LENGTH, 32'd0);
    write_register(ADMIN_CYCLE_TIME, 32'd1000);
    write_register(CONFIG_CHANGE, 32'd1, 1'b1);
    write_register(ADMIN_LIST_LENGTH, 32'd1);
    write_register(ADMIN_CYCLE_TIME, 32'd0);
    write_register(CONFIG_CHANGE, 32'd1, 1'b1);
    write_register(CONFIG_CHANGE, 32'd0);
    expect_register(CONFIG_CHANGE, 32'd0);

    // A single hold entry
    change_list(1, gates, operation, interval, 0, 1000, change_at);
    wait_switch(change_at, 1, 1000);
    wait_cycles(10);
    read_register(STATUS, data);
    if (data !== 32'h0001_0001) fail($sformatf("STATUS %h with a hold entry", data));
    expect_register(OPER_ENTRY, 32'h101);
    expect_register(OPER_ENTRY + 4, 32'd100);

    // Clearing gate enable drops the list and a pending change
    change_list(1, gates, operation, interval, longint'(time_ns) + 100000, 1000, change_at);
    set_control(1'b0, 1'b1);
    expect_register(CONFIG_CHANGE, 32'd0);
    expect_register(STATUS, 32'd0);
    change_open = 1'b0;

    // Counter clear
    push_frame(3, 64, 10);
    source_enable[3] = 1'b1;
    drain(150000);
    expect_counter(3, TX_FRAMES, 1);
    expect_counter(3, LENGTH_MISMATCH, 1);
    write_register(COUNTERS + 16'd48 + 16'(TX_FRAMES), 32'd0);
    write_register(COUNTERS + 16'd48 + 16'(LENGTH_MISMATCH), 32'd0);
    expect_counter(3, TX_FRAMES, 0);
    expect_counter(3, LENGTH_MISMATCH, 0);
    sent[3] = 0;
    mismatched[3] = 0;
    check_counters();
  endtask

  task automatic reset_traffic();
    int gates[] = '{'hFF, 'h3C};
    int operation[] = '{SET_GATES, SET_GATES};
    int interval[] = '{3000, 3000};
    longint change_at;
    logic [31:0] data;
    bit error;
    int done;

    set_preemptable('h0F);
    set_control(1'b1, 1'b0);
    ready_percent[0] = 50;
    ready_percent[1] = 50;
    change_list(2, gates, operation, interval, longint'(time_ns) + 8000, 6000, change_at);
    wait_switch(change_at, 2, 6000);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      fill(c, 30, 100, 800);
      source_enable[c] = 1'b1;
    end
    while (!(m_axis_tvalid[0] && m_axis_tvalid[1])) @(posedge clk);
    wait_cycles(3);

    // Reset in mid-frame: outputs low up to the third edge after rst_n rises
    rst_n <= 1'b0;
    @(posedge clk);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      source_queue[c].delete();
      expected[c].delete();
      source_beat[c] = 0;
      source_enable[c] = 1'b0;
    end
    epochs.delete();
    epochs.push_back('{from_time: 0, has_list: 1'b0, length: 0, cycle_time: 1, base: 0,
                       gates: '{default: 0}, interval: '{default: 0},
                         operation: '{default: 0}});
    frame_preemption = 0;
    change_open = 1'b0;
    for (int m = 0; m < NUM_MACS; m++) begin
      sink_in_frame[m] = 1'b0;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      sent[c] = 0;
      mismatched[c] = 0;
    end
    wait_cycles(2);
    rst_n <= 1'b1;
    for (int edge_count = 0; edge_count < 3; edge_count++) begin
      @(posedge clk);
      if (s_axis_tready != '0 || m_axis_tvalid != '0 || pready || preempt_hold) begin
        fail("an output is active in reset");
      end
    end

    // First cycle after reset: an APB read and a frame offered on class 6
    push_frame(6, 64, 64);
    source_enable[6] = 1'b1;
    s_axis_tvalid[6] <= 1'b1;
    s_axis_tdata[6] <= beat_data(6, expected[6][0].id, 0);
    s_axis_tkeep[6] <= 8'hFF;
    s_axis_tlast[6] <= 1'b0;
    s_axis_tuser[6] <= 12'd64;
    apb_access(1'b0, ID, '0, data, error, done);
    if (error || data != 32'h4D4C_5401) fail("ID read in the first cycle after reset");
    if (start_cycle[6].size() == 0 || start_cycle[6][$] != done - 2) begin
      fail("frame offered in the first cycle after reset did not start at once");
    end
    expect_register(CONTROL, 32'd0);
    expect_register(OPER_LIST_LENGTH, 32'd0);
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  task automatic hold_at_switch();
    // The new list has no hold, and its change time ends the entry before a hold entry
    int gates[] = '{'h7F, 'h80, 'h7F};
    int operation[] = '{SET_GATES, HOLD, RELEASE};
    int interval[] = '{6000, 3000, 3000};
    int new_gates[] = '{'hFF, 'hFF};
    int new_operation[] = '{SET_GATES, SET_GATES};
    int new_interval[] = '{5000, 5000};
    longint change_at;
    longint first_change;
    int from;

    set_preemptable('h0F);
    set_control(1'b1, 1'b1);
    write_register(HOLD_ADVANCE, 32'd1000);
    change_list(3, gates, operation, interval, longint'(time_ns) + 8000, 12000, first_change);
    wait_switch(first_change, 3, 12000);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      fill(c, 40, 64, 500);
      source_enable[c] = 1'b1;
    end
    while (longint'(time_ns) < first_change + 12000 + 1000) @(posedge clk);
    change_list(2, new_gates, new_operation, new_interval, first_change + 3 * 12000 + 6000,
                10000, change_at);
    from = first_cycle_at(change_at - 12000 + 9000, change_write_cycle);
    wait_switch(change_at, 2, 10000);
    while (longint'(time_ns) < change_at + 20000) @(posedge clk);
    for (int k = from + DECISION_LAG; k < first_cycle_at(change_at + 20000, from); k++) begin
      if (hold_history[k % HISTORY]) fail($sformatf("preempt_hold high at cycle %0d", k));
    end
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  task automatic step_back_realign();
    int gates[] = '{'h01, 'h02};
    int operation[] = '{SET_GATES, SET_GATES};
    int interval[] = '{5000, 5000};
    longint change_at;
    longint realigned;
    int jumped;
    int k;

    set_control(1'b1, 1'b0);
    change_list(2, gates, operation, interval, longint'(time_ns) + 8000, 10000, change_at);
    wait_switch(change_at, 2, 10000);
    fill(1, 300, 64, 64);
    source_enable[1] = 1'b1;
    while (longint'(time_ns) < change_at + 120000 + 2000) @(posedge clk);

    // Ten cycles back from inside entry 0: realign to the lattice instead of waiting 100 us
    model_on = 1'b0;
    jumped = cycle;
    jump_ns = -100000;
    wait_cycles(100);
    while (time_of(jumped) - time_of(jumped - 1) > 0) jumped++;
    realigned = change_at + ((time_of(jumped) + REALIGN_LEAD_NS - change_at) / 10000) * 10000;
    while (longint'(time_ns) < realigned + 7000) @(posedge clk);
    k = first_cycle_at(realigned + 5000, jumped + CHANGE_CYCLES + DECISION_LAG);
    if (first_start(1, jumped) != k + DECISION_LAG) begin
      fail($sformatf("class 1 after the step back at %0d, %0d expected", first_start(1, jumped),
                     k + DECISION_LAG));
    end
    set_control(1'b0, 1'b0);
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  // A change cancelled by clearing gate enable leaves no change time behind
  task automatic change_cancel();
    int gates[] = '{'h01, 'h02};
    int operation[] = '{SET_GATES, SET_GATES};
    int interval[] = '{7000, 7000};
    longint first_change;
    longint dropped_change;
    longint change_at;

    set_control(1'b1, 1'b0);
    change_list(2, gates, operation, interval, longint'(time_ns) + 8000, 14000, first_change);
    wait_switch(first_change, 2, 14000);

    // Gate enable cleared while the change time is computed
    change_list(2, gates, operation, interval, longint'(time_ns) + 50000, 14000, dropped_change);
    set_control(1'b0, 1'b0);
    expect_register(CONFIG_CHANGE, 32'd0);
    wait_cycles(2 * CHANGE_CYCLES);

    set_control(1'b1, 1'b0);
    change_list(2, gates, operation, interval, longint'(time_ns) + 90000, 14000, change_at);
    if (change_at == dropped_change) fail("test set-up gives the same change time twice");
    wait_switch(change_at, 2, 14000);
    check_counters();
  endtask

  // A step forward past the cycle end while a hold entry runs starts a realignment. The release
  // that follows is already due, so hold falls at the first step on the new time.
  task automatic release_after_step();
    int gates[] = '{'h7F, 'h80};
    int operation[] = '{RELEASE, HOLD};
    int interval[] = '{5000, 5000};
    longint change_at;
    int held;

    set_preemptable('h0F);
    set_control(1'b1, 1'b1);
    change_list(2, gates, operation, interval, longint'(time_ns) + 8000, 10000, change_at);
    wait_switch(change_at, 2, 10000);

    while (longint'(time_ns) < change_at + 3 * 10000 + 7000) @(posedge clk);
    if (!preempt_hold) fail("preempt_hold low in the hold entry");
    jump_ns = 55500;
    @(posedge clk);
    held = 0;
    while (preempt_hold && held < 200) begin
      @(posedge clk);
      held++;
    end
    if (held > DECISION_LAG + 4) begin
      fail($sformatf("preempt_hold fell %0d cycles after the step, %0d at most expected", held,
                     DECISION_LAG + 4));
    end
    set_control(1'b0, 1'b0);
    check_counters();
  endtask

  // Lands time_ns exactly on target at the next edge and returns the first cycle of the new time
  task automatic jump_to(longint target, output int jumped);
    @(negedge clk);
    jump_ns = target - longint'(time_ns);
    jumped = cycle + 1;
    @(posedge clk);
  endtask

  function automatic longint aligned(longint t);
    return (t / 16) * 16;
  endfunction

  // The running entry in STATUS must be the model's for the time of the read
  task automatic expect_entry_now(string what);
    logic [31:0] data;
    bit error;
    int done;
    int gates;
    longint entry_end;
    int early_entry;
    int late_entry;
    apb_access(1'b0, STATUS, '0, data, error, done);
    model_state(epoch_for(time_of(done - 5)), time_of(done - 5), gates, entry_end, early_entry);
    model_state(epoch_for(time_of(done)), time_of(done), gates, entry_end, late_entry);
    if (!data[0] || (int'(data[15:8]) != early_entry && int'(data[15:8]) != late_entry)) begin
      fail($sformatf("%s: STATUS %h, entry %0d expected at time %0d", what, data, late_entry,
                     time_of(done)));
    end
  endtask

  // A class open across three short entries and the list's wrap sends a frame longer than any one
  // of them, and a frame 8 ns longer than the whole run waits.
  task automatic open_across_entries();
    int gates[] = '{'h05, 'h02, 'h05, 'h05};
    int operation[] = '{SET_GATES, SET_GATES, SET_GATES, SET_GATES};
    int interval[] = '{1200, 1200, 1200, 1200};
    longint change_at;
    longint run_start;
    int from;

    set_control(1'b1, 1'b0);
    change_list(4, gates, operation, interval, aligned(longint'(time_ns)) + 16000, 4800,
                change_at);
    wait_switch(change_at, 4, 4800);
    run_start = change_at + 2400;
    while (run_start < longint'(time_ns) + 1500) run_start += 4800;
    while (longint'(time_ns) < run_start - 1100) @(posedge clk);
    push_frame(0, 426, 426);
    push_frame(2, 427, 427);
    source_enable[0] = 1'b1;
    source_enable[2] = 1'b1;
    from = cycle;
    while (longint'(time_ns) < run_start + 3 * 4800) @(posedge clk);

    if (time_of(first_cycle_at(run_start, from)) != run_start) fail("time not aligned to the run");
    expect_first_start(0, run_start, from, "frame filling three entries exactly");
    if (start_cycle[2].size() != 0) fail("frame overrunning the run by 8 ns was sent");
    expect_counter(2, GUARD_BAND_WAITS, 1);
    expect_counter(0, GUARD_BAND_WAITS, 0);
    set_control(1'b0, 1'b0);
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  // A known change time inside the run hands the open time over to the new list's first entry
  task automatic open_across_change();
    int gates[] = '{'h02, 'h05};
    int operation[] = '{SET_GATES, SET_GATES};
    int interval[] = '{2400, 2400};
    int new_gates[] = '{'h05, 'h02};
    int new_operation[] = '{SET_GATES, SET_GATES};
    int new_interval[] = '{1600, 1600};
    longint first_change;
    longint change_at;
    longint run_start;
    int from;

    set_control(1'b1, 1'b0);
    change_list(2, gates, operation, interval, aligned(longint'(time_ns)) + 16000, 4800,
                first_change);
    wait_switch(first_change, 2, 4800);
    run_start = first_change + 2400;
    while (run_start < longint'(time_ns) + 3 * 4800) run_start += 4800;
    change_list(2, new_gates, new_operation, new_interval, run_start + 800, 3200, change_at);
    if (change_at != run_start + 800) fail("change time is not the base time");
    while (longint'(time_ns) < run_start - 2000) @(posedge clk);
    push_frame(0, 276, 276);
    push_frame(2, 277, 277);
    source_enable[0] = 1'b1;
    source_enable[2] = 1'b1;
    from = cycle;
    wait_switch(change_at, 2, 3200);
    while (longint'(time_ns) < change_at + 3 * 3200) @(posedge clk);

    if (time_of(first_cycle_at(run_start, from)) != run_start) fail("time not aligned to the run");
    expect_first_start(0, run_start, from, "frame running on into the new list");
    if (start_cycle[2].size() != 0) fail("frame overrunning the new list's entry was sent");
    expect_counter(2, GUARD_BAND_WAITS, 1);
    set_control(1'b0, 1'b0);
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  // A frame started on an idle link counts its whole wire time in the next cycle, so a second
  // frame that would fit one cycle's fall later waits on the shared link.
  task automatic busy_time();
    int gates[] = '{'h00, 'h03};
    int operation[] = '{SET_GATES, SET_GATES};
    int interval[] = '{2000, int'(wire_ns(64) + wire_ns(100)) + 8};
    longint cycle_time = 2000 + wire_ns(64) + wire_ns(100) + 8;
    longint change_at;
    longint opens;
    int from;

    set_preemptable('h01);
    set_control(1'b1, 1'b0);
    change_list(2, gates, operation, interval, aligned(longint'(time_ns)) + 16000, cycle_time,
                change_at);
    wait_switch(change_at, 2, cycle_time);
    opens = change_at + 2000;
    if (longint'(time_ns) > opens - 200) fail("test set-up is late for the first entry 1");
    push_frame(1, 100, 100);
    push_frame(0, 64, 64);
    source_enable[0] = 1'b1;
    source_enable[1] = 1'b1;
    from = cycle;
    while (longint'(time_ns) < opens + 2 * cycle_time) @(posedge clk);

    if (time_of(first_cycle_at(opens, from)) != opens) fail("time not aligned to entry 1");
    expect_first_start(1, opens, from, "express frame on the idle link");
    expect_first_start(0, opens + cycle_time, from, "preemptable frame one cycle's fall short");
    expect_counter(0, GUARD_BAND_WAITS, 1);
    set_control(1'b0, 1'b0);
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  // Steps of one cycle, one cycle time and ten cycle times, back and forward, at and around the
  // base time and while a change is pending. After each the running entry must be the one that
  // holds the time within the settle bound, and starts are checked against the model again.
  localparam int SETTLE_CYCLES = 136 + 6 * 2;

  task automatic settle_after(int jumped, string what);
    model_from = jumped + 1000000;
    while (cycle < jumped + SETTLE_CYCLES) @(posedge clk);
    expect_entry_now(what);
    model_from = cycle;
    wait_cycles(300);
    expect_entry_now({what, ", later"});
  endtask

  task automatic step_sizes();
    int gates[] = '{'h01, 'h02};
    int operation[] = '{SET_GATES, SET_GATES};
    int interval[] = '{4000, 6000};
    int new_gates[] = '{'h02, 'h01};
    int new_interval[] = '{5000, 3000};
    int short_interval[] = '{500, 500};
    longint sizes[] = '{16, 10000, 100000};
    longint change_at;
    longint base;
    longint next_change;
    longint cycle_start;
    int jumped;
    logic [31:0] data;

    set_control(1'b1, 1'b0);
    for (int c = 0; c < 2; c++) begin
      fill(c, 4000, 64, 64);
      source_enable[c] = 1'b1;
    end
    base = aligned(longint'(time_ns)) + 16000;
    change_list(2, gates, operation, interval, base, 10000, change_at);
    wait_switch(change_at, 2, 10000);
    epoch_pin = epochs.size() - 1;

    // Around the base time: to just before it, onto it, and ten cycle times before it
    jump_to(base - 16, jumped);
    settle_after(jumped, "one cycle before the base time");
    jump_to(base, jumped);
    settle_after(jumped, "onto the base time");
    jump_to(base + 16, jumped);
    settle_after(jumped, "one cycle after the base time");
    jump_to(base - 100000 + 2000, jumped);
    settle_after(jumped, "ten cycle times before the base time");
    jump_to(base - 10000 + 7000, jumped);
    settle_after(jumped, "one cycle time before the base time");

    // Inside the lattice, each size both ways from inside entry 1
    foreach (sizes[index]) begin
      for (int direction = 0; direction < 2; direction++) begin
        cycle_start = base + floor_cycles(longint'(time_ns) - base, 10000) * 10000;
        while (longint'(time_ns) < cycle_start + 10000 + 6000) @(posedge clk);
        jump_to(longint'(time_ns) + (direction == 0 ? sizes[index] : -sizes[index]), jumped);
        settle_after(jumped, $sformatf("step of %s%0d ns", direction == 0 ? "+" : "-",
                                       sizes[index]));
      end
    end

    // While a change is pending: the running list follows the steps and X stays put
    next_change = aligned(longint'(time_ns)) + 300000;
    change_list(2, new_gates, operation, new_interval, next_change, 8000, change_at);
    wait_cycles(CHANGE_CYCLES + 2);
    expect_register(CONFIG_CHANGE_TIME, change_at[31:0]);
    jump_to(longint'(time_ns) - 100000, jumped);
    settle_after(jumped, "ten cycle times back with a change pending");
    jump_to(longint'(time_ns) + 10000, jumped);
    settle_after(jumped, "one cycle time forward with a change pending");
    jump_to(longint'(time_ns) - 16, jumped);
    settle_after(jumped, "one cycle back with a change pending");
    expect_register(CONFIG_CHANGE, 32'd1);
    expect_register(CONFIG_CHANGE_TIME, change_at[31:0]);

    // Forward past X switches at the next step
    model_from = cycle + 1000000;
    jump_to(change_at + 3000, jumped);
    wait_cycles(8);
    expect_register(CONFIG_CHANGE, 32'd0);
    expect_register(OPER_CYCLE_TIME, 32'd8000);
    change_open = 1'b0;
    epoch_pin = epochs.size() - 1;
    model_from = cycle;
    wait_cycles(300);
    expect_entry_now("after the switch");
    read_register(STATUS, data);

    // A 1 us cycle, shorter than a realignment, still settles after a step back
    model_from = cycle + 1000000;
    change_list(2, gates, operation, short_interval, aligned(longint'(time_ns)) + 16000, 1000,
                change_at);
    wait_switch(change_at, 2, 1000);
    change_open = 1'b0;
    epoch_pin = epochs.size() - 1;
    jump_to(longint'(time_ns) - 10000 + 300, jumped);
    settle_after(jumped, "ten cycle times back in a 1 us cycle");
    epoch_pin = -1;

    for (int c = 0; c < 2; c++) source_enable[c] = 1'b0;
    set_control(1'b0, 1'b0);
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  // One shift-and-subtract engine serves the change time and the realignment. Each waits while the
  // other computes, and the change goes first when both ask in one step.
  bit engine_collision = 1'b0;

  always @(posedge clk) begin
    if (dut.u_schedule.grant_change && dut.u_schedule.realign_ask) engine_collision <= 1'b1;
  end

  // No start decided on a step from first to last, and class c's first start after that on the
  // step on T(k)
  task automatic expect_quiet_then(int first, int last, int c, int k, string what);
    for (int other = 0; other < NUM_CLASSES; other++) begin
      foreach (start_cycle[other][index]) begin
        int step = start_cycle[other][index] - DECISION_LAG;
        if (step >= first && step <= last) begin
          fail($sformatf("%s: class %0d started on step %0d", what, other, step));
        end
      end
    end
    if (first_start(c, first) != k + DECISION_LAG) begin
      fail($sformatf("%s: class %0d started at %0d, %0d expected", what, c, first_start(c, first),
                     k + DECISION_LAG));
    end
  endtask

  task automatic engine_arbitration();
    int gates[] = '{'h01, 'h02};
    int operation[] = '{SET_GATES, SET_GATES};
    int interval[] = '{6000, 4000};
    longint change_at;
    longint cycle_start;
    longint new_base;
    longint expected_change;
    longint realign_time;
    int jumped;
    int written;
    int k;
    logic [31:0] unused;
    bit error;

    set_control(1'b1, 1'b0);
    change_list(2, gates, operation, interval, aligned(longint'(time_ns)) + 16000, 10000,
                change_at);
    wait_switch(change_at, 2, 10000);
    for (int c = 0; c < 2; c++) begin
      fill(c, 3000, 64, 64);
      source_enable[c] = 1'b1;
    end
    model_on = 1'b0;

    // Realignment waits for a change that is computing. Ten cycles after the write a step back
    // into entry 0 asks for the engine, which it gets at the change's last step.
    cycle_start = change_at + floor_cycles(longint'(time_ns) - change_at, 10000) * 10000;
    while (longint'(time_ns) < cycle_start + 10000 + 7000) @(posedge clk);
    cycle_start += 10000;
    change_list(2, gates, operation, interval, aligned(longint'(time_ns)) + 500000, 10000,
                expected_change);
    written = change_write_cycle;
    while (cycle < written + 9) @(negedge clk);
    jump_to(cycle_start + 5200, jumped);
    if (jumped != written + 11) fail("test set-up missed the step");
    wait_cycles(2 * CHANGE_CYCLES + 200);
    realign_time = cycle_start + floor_cycles(time_of(written + CHANGE_CYCLES) + REALIGN_LEAD_NS -
                                              cycle_start, 10000) * 10000;
    if (realign_time != cycle_start) fail("test set-up realigns to another cycle");
    // Entry 0 of the realigned cycle is over, so entry 1 follows three steps later
    k = written + 2 * CHANGE_CYCLES + 3;
    if (time_of(k) < cycle_start + 6000) fail("test set-up leaves entry 0 due");
    expect_quiet_then(jumped, k - 1, 1, k, "realignment behind a change");
    expect_register(CONFIG_CHANGE_TIME, expected_change[31:0]);
    set_control(1'b0, 1'b0);

    // A change waits for a realignment that is computing, and takes t0 from the step that ends it
    set_control(1'b1, 1'b0);
    change_list(2, gates, operation, interval, aligned(longint'(time_ns)) + 16000, 10000,
                change_at);
    wait_switch(change_at, 2, 10000);
    cycle_start = change_at + floor_cycles(longint'(time_ns) - change_at, 10000) * 10000;
    while (longint'(time_ns) < cycle_start + 10000 + 7000) @(posedge clk);
    cycle_start += 10000;
    new_base = cycle_start + 5200 + 600;
    write_register(ADMIN_BASE_TIME, new_base[31:0]);
    write_register(ADMIN_BASE_TIME + 4, new_base[63:32]);
    jump_to(cycle_start + 5200, jumped);
    apb_access(1'b1, CONFIG_CHANGE, 32'd1, unused, error, written);
    if (error) fail("CONFIG_CHANGE refused");
    wait_cycles(2 * CHANGE_CYCLES + 10);
    if (time_of(written) > new_base || time_of(jumped + CHANGE_CYCLES) <= new_base) begin
      fail("test set-up does not put the base time between the write and the realignment");
    end
    // From t0 = T(jumped + 67) the base time is past, so X is one cycle later
    expect_register(CONFIG_CHANGE_TIME, 32'(new_base + 10000));
    k = jumped + 2 * CHANGE_CYCLES;
    for (int other = 0; other < NUM_CLASSES; other++) begin
      foreach (start_cycle[other][index]) begin
        int step = start_cycle[other][index] - DECISION_LAG;
        if (step >= written && step < k) fail($sformatf("class %0d started on step %0d", other,
                                                         step));
      end
    end
    set_control(1'b0, 1'b0);

    // Both ask in one step: the change first, from the stepped time
    set_control(1'b1, 1'b0);
    change_list(2, gates, operation, interval, aligned(longint'(time_ns)) + 16000, 10000,
                change_at);
    wait_switch(change_at, 2, 10000);
    cycle_start = change_at + floor_cycles(longint'(time_ns) - change_at, 10000) * 10000;
    while (longint'(time_ns) < cycle_start + 10000 + 7000) @(posedge clk);
    cycle_start += 10000;
    new_base = cycle_start + 5200 - 500 - 14 * 7000;
    write_register(ADMIN_BASE_TIME, new_base[31:0]);
    write_register(ADMIN_BASE_TIME + 4, new_base[63:32]);
    write_register(ADMIN_CYCLE_TIME, 32'd7000);
    engine_collision = 1'b0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = CONFIG_CHANGE;
    pwdata = 32'd1;
    @(negedge clk);
    penable = 1'b1;
    jump_ns = cycle_start + 5200 - longint'(time_ns);
    @(negedge clk);
    while (!pready) @(negedge clk);
    if (pslverr) fail("CONFIG_CHANGE refused");
    written = cycle;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    wait_cycles(2 * CHANGE_CYCLES + 200);
    if (!engine_collision) fail("test set-up missed the step of the write");
    if (time_of(written) != cycle_start + 5200) fail("test set-up stepped at another cycle");
    expected_change = time_of(written) + 7000 - (time_of(written) - new_base) % 7000;
    expect_register(CONFIG_CHANGE_TIME, expected_change[31:0]);
    k = written + 2 * CHANGE_CYCLES + 3;
    if (time_of(k) < cycle_start + 6000) fail("test set-up leaves entry 0 due");
    expect_quiet_then(written, k - 1, 1, k, "realignment in the step of the write");
    set_control(1'b0, 1'b0);

    for (int c = 0; c < 2; c++) source_enable[c] = 1'b0;
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  // Five one-beat frames declaring 4,095 bytes on a class that is always open owe more wire time
  // than the open-time range. A class 0 frame must then wait for the whole busy time to fall.
  task automatic long_busy_time();
    int gates[] = '{'hFF, 'h80, 'hFF, 'hFF};
    int operation[] = '{SET_GATES, SET_GATES, SET_GATES, SET_GATES};
    int interval[] = '{2000, 3000, 2000, 5000};
    longint change_at;
    longint busy = 0;  // eighths of a nanosecond
    longint peak = 0;
    int expected_start = -1;
    int first;
    int offered;

    set_control(1'b1, 1'b0);
    change_list(4, gates, operation, interval, aligned(longint'(time_ns)) + 16000, 12000,
                change_at);
    wait_switch(change_at, 4, 12000);
    for (int index = 0; index < 5; index++) push_frame(7, 8, 4095);
    source_enable[7] = 1'b1;
    while (start_cycle[7].size() < 5) @(posedge clk);
    push_frame(0, 60, 60);
    source_enable[0] = 1'b1;
    wait_cycles(12000);

    // Busy time by the rule from the recorded starts, up to the first cycle in which the class 0
    // frame is offered and fits its open time. The frame stays offered until it starts.
    first = start_cycle[7][0];
    offered = first;
    while (offered < cycle && !valid_history[offered % HISTORY][0]) offered++;
    for (int n = first; n < cycle - 2 && expected_start < 0; n++) begin
      if (n >= offered &&
          wire_ns(60) + (busy + 7) / 8 <= open_time(time_of(n - DECISION_LAG), 0)) begin
        expected_start = n;
      end
      busy = (busy > 125) ? busy - 125 : 0;
      foreach (start_cycle[7][index]) begin
        if (start_cycle[7][index] == n) busy += 8 * wire_ns(4095);
      end
      if (busy > peak) peak = busy;
    end
    if (peak / 8 <= OPEN_UNLIMITED) fail($sformatf("busy time peaked at only %0d ns", peak / 8));
    if (expected_start < 0) fail("class 0 frame never fits within the run");
    if (first_start(0, first) != expected_start) begin
      fail($sformatf("class 0 started at cycle %0d, %0d expected, %0d ns busy at its peak",
                     first_start(0, first), expected_start, peak / 8));
    end

    set_control(1'b0, 1'b0);
    drain(150000);
    check_all_sent();
    check_counters();
  endtask

  // Runs one transfer whose setup phase falls in the planned cycle
  task automatic access_from(bit write, logic [15:0] address, int setup, output logic [31:0] data);
    bit error;
    int done;
    @(negedge clk);
    if (cycle >= setup) fail("transfer planned too late");
    while (cycle < setup - 1) @(negedge clk);
    apb_access(write, address, '0, data, error, done);
    if (error || done != setup + 2) begin
      fail($sformatf("transfer set up in cycle %0d, %0d planned", done - 2, setup));
    end
  endtask

  // The express MAC takes the tlast of a held one-beat class 5 frame in cycle t only. Returns the
  // count after a read set up in cycle t + offset, or after a clear completing then.
  task automatic held_frame_point(logic [15:0] address, int declared, bit clear, int offset,
                                  output logic [31:0] data);
    int t;

    write_register(address, 32'd0);
    push_frame(5, 8, declared);
    source_enable[5] = 1'b1;
    while (!sink_in_frame[0]) @(posedge clk);
    @(negedge clk);
    t = cycle + 12;
    ready_cycle[0] = t;
    if (clear) begin
      access_from(1'b1, address, t + offset - 2, data);
    end else begin
      access_from(1'b0, address, t + offset, data);
    end
    while (expected[5].size() > 0) @(posedge clk);
    if (clear) read_register(address, data);
  endtask

  // A one-beat frame declaring 4,095 bytes offered in cycle t on a gate open for less than its wire
  // time is held back there, which is its GUARD_BAND_WAITS event
  task automatic guard_wait_point(int c, bit clear, int offset, output logic [31:0] data);
    logic [15:0] address = COUNTERS + 16'(16 * c + GUARD_BAND_WAITS);
    int t;

    push_frame(c, 8, 4095);
    @(negedge clk);
    t = cycle + 12;
    fork
      begin
        while (cycle < t - 1) @(negedge clk);
        source_enable[c] = 1'b1;
      end
      if (clear) begin
        access_from(1'b1, address, t + offset - 2, data);
      end else begin
        access_from(1'b0, address, t + offset, data);
      end
    join
    wait_cycles(4);
    if (valid_history[(t - 1) % HISTORY][c] || !valid_history[t % HISTORY][c] ||
        open_time(time_of(t - DECISION_LAG), c) == 0) begin
      fail($sformatf("class %0d frame not offered on an open gate in cycle %0d", c, t));
    end
    if (clear) read_register(address, data);
  endtask

  // A read set up in cycle t + offset shows an event of cycle t when offset > 0, and a clear
  // completing in cycle t + offset leaves it counted when offset <= 0
  function automatic string sweep_expected(bit clear);
    string text = "";
    for (int offset = -3; offset <= 3; offset++) begin
      text = {text, $sformatf(" %0d", (clear && offset <= 0) || (!clear && offset > 0))};
    end
    return text;
  endfunction

  task automatic check_sweep(string counter, bit clear, string seen);
    string action = "read";
    if (clear) action = "cleared";
    if (seen != sweep_expected(clear)) begin
      fail($sformatf("%s %s from t - 3 to t + 3 gives%s,%s expected", counter, action, seen,
                     sweep_expected(clear)));
    end
  endtask

  task automatic counter_timing();
    int gates[] = '{'h7F, 'h00};
    int operation[] = '{SET_GATES, SET_GATES};
    int interval[] = '{30000, 10000};
    longint change_at;
    longint opens;
    logic [31:0] data;
    string seen;

    // TX_FRAMES and LENGTH_MISMATCH with no list
    ready_cycle[0] = 0;
    for (int clear = 0; clear < 2; clear++) begin
      seen = "";
      for (int offset = -3; offset <= 3; offset++) begin
        held_frame_point(COUNTERS + 16'(80 + TX_FRAMES), 8, clear[0], offset, data);
        seen = {seen, $sformatf(" %0d", data)};
      end
      check_sweep("TX_FRAMES[5]", clear[0], seen);
      seen = "";
      for (int offset = -3; offset <= 3; offset++) begin
        held_frame_point(COUNTERS + 16'(80 + LENGTH_MISMATCH), 9, clear[0], offset, data);
        seen = {seen, $sformatf(" %0d", data)};
      end
      check_sweep("LENGTH_MISMATCH[5]", clear[0], seen);
    end
    ready_cycle[0] = -1;

    // GUARD_BAND_WAITS, one class per point, and a new list for the clears because each frame
    // waits only once
    for (int clear = 0; clear < 2; clear++) begin
      set_control(1'b1, 1'b0);
      change_list(2, gates, operation, interval, aligned(longint'(time_ns)) + 16000, 40000,
                  change_at);
      wait_switch(change_at, 2, 40000);
      opens = change_at;
      while (opens + 1000 < longint'(time_ns)) opens += 40000;
      while (longint'(time_ns) < opens + 1000) @(posedge clk);
      for (int c = 0; c < NUM_CLASSES; c++) source_enable[c] = 1'b0;
      seen = "";
      for (int c = 0; c < 7; c++) begin
        guard_wait_point(c, clear[0], c - 3, data);
        seen = {seen, $sformatf(" %0d", data)};
      end
      if (longint'(time_ns) > opens + 30000 - 1000) fail("guard band points ran past entry 0");
      check_sweep("GUARD_BAND_WAITS", clear[0], seen);
      set_control(1'b0, 1'b0);
      drain(150000);
      check_all_sent();
    end
  endtask

  // MAIN
  initial begin
    time_ns = 64'd1_000_000;
    rst_n = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    s_axis_tvalid = '0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = '0;
    s_axis_tuser = '0;
    m_axis_tready = '0;
    for (int m = 0; m < NUM_MACS; m++) begin
      ready_percent[m] = 100;
      ready_cycle[m] = -1;
    end
    epochs.push_back('{from_time: 0, has_list: 1'b0, length: 0, cycle_time: 1, base: 0,
                       gates: '{default: 0}, interval: '{default: 0},
                         operation: '{default: 0}});
    if (!$value$plusargs("test=%s", test_name)) test_name = "tas_two_entry_list";

    // Reset falls after time 0, so the asynchronous reset sees an edge whatever the random initial
    // state of the flops. A reset already low at time 0 would wait for the first clock edge.
    #1;
    reset_block();
    // Each test runs in a fork of its own, which Verilator compiles as a coroutine of its own
    case (test_name)
      "tas_two_entry_list": fork two_entry_list(); join
      "tas_guard_band": fork guard_band(); join
      "tas_last_entry_held": fork last_entry_held(); join
      "tas_change_future": fork change_future(); join
      "tas_change_past": fork change_past(); join
      "tas_preemption": fork preemption(); join
      "tas_time_steps": fork time_steps(); join
      "tas_wrong_lengths": fork wrong_lengths(); join
      "tas_one_beat_frames": fork one_beat_frames(); join
      "tas_backpressure": fork backpressure(); join
      "tas_registers": fork registers(); join
      "tas_reset_traffic": fork reset_traffic(); join
      "tas_hold_at_switch": fork hold_at_switch(); join
      "tas_step_back_realign": fork step_back_realign(); join
      "tas_change_cancel": fork change_cancel(); join
      "tas_release_after_step": fork release_after_step(); join
      "tas_open_across_entries": fork open_across_entries(); join
      "tas_open_across_change": fork open_across_change(); join
      "tas_busy_time": fork busy_time(); join
      "tas_step_sizes": fork step_sizes(); join
      "tas_engine_arbitration": fork engine_arbitration(); join
      "tas_long_busy_time": fork long_busy_time(); join
      "tas_counter_timing": fork counter_timing(); join
      default: fail("unknown test");
    endcase
    $display("%s: %0d express and %0d preemptable frames", test_name, starts_on_mac[0],
             starts_on_mac[1]);
    $display("RESULT %s PASS", test_name);
    finished = 1'b1;
    $finish;
  end

  initial begin
    #(longint'(WATCHDOG_CYCLES) * 10);
    fail("watchdog");
  end

  final begin
    if (!finished) $display("RESULT %s FAIL simulation stopped early", test_name);
  end

endmodule
