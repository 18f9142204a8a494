module mlw_tb_tas
  import mlw_tb_pkg::*;
  import mlw_tas_model_pkg::*;
#(
  parameter int unsigned NUM_CLASSES = 8,
  parameter int unsigned LIST_DEPTH = 64,
  parameter string BUILD_NAME = "tas"
);

  localparam realtime CLOCK_PERIOD = 15.625ns;  // 64 MHz
  localparam int TUSER_W = 12;
  localparam int EXPRESS = 0;
  localparam int PREEMPTABLE = 1;
  localparam int STREAMS = NUM_CLASSES + 2;  // stream checker ports, the MACs after the classes
  localparam int SETTLE_CYCLES = 136;  // a step settles within this plus 6 per oper entry
  localparam int SETTLE_PER_ENTRY = 6;

  // FRAMES
  class tas_frame;
    int class_id;
    int seq;
    int length;  // bytes in the beats
    int stated_length;  // tuser of the first beat
    bit preemptable;
    longint offer_cycle;  // first cycle in which the source may offer it
    longint start_cycle;
    longint start_time;
    int epoch;
    bit started;
    bit delivered;
    bit cut;
  endclass

  // Frame content is formed through a class, because Verilator expands a module function at every
  // call of an unrolled loop and the per-cycle code then takes long to compile
  class tas_payload;
    static function logic [63:0] beat(int c, int seq, int length, int index);
      return beat_data(c, seq, length, index);
    endfunction
  endclass

  // CLOCK, RESET AND TIME
  logic clk;
  logic rst_n;
  longint cycle;
  int reset_edges;
  logic in_reset;
  logic armed;
  longint start_time;
  logic [63:0] time_ns;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_edges <= 0;
    else if (reset_edges < 3) reset_edges <= reset_edges + 1;
  end

  assign in_reset = !rst_n || reset_edges < 3;

  mlw_tas_time_source u_time (
    .clk(clk),
    .cycle(cycle),
    .start_time(start_time),
    .time_ns(time_ns)
  );

  // DESIGN
  logic [NUM_CLASSES-1:0] s_axis_tvalid;
  logic [NUM_CLASSES-1:0] s_axis_tready;
  logic [NUM_CLASSES-1:0][63:0] s_axis_tdata;
  logic [NUM_CLASSES-1:0][7:0] s_axis_tkeep;
  logic [NUM_CLASSES-1:0] s_axis_tlast;
  logic [NUM_CLASSES-1:0][TUSER_W-1:0] s_axis_tuser;
  logic [1:0] m_axis_tvalid;
  logic [1:0] m_axis_tready;
  logic [1:0][63:0] m_axis_tdata;
  logic [1:0][7:0] m_axis_tkeep;
  logic [1:0] m_axis_tlast;
  logic preempt_hold;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  mlw_tas #(
    .NUM_CLASSES(NUM_CLASSES),
    .LIST_DEPTH (LIST_DEPTH)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .time_ns(time_ns),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tkeep(s_axis_tkeep),
    .s_axis_tlast(s_axis_tlast),
    .s_axis_tuser(s_axis_tuser),
    .m_axis_express_tvalid(m_axis_tvalid[EXPRESS]),
    .m_axis_express_tready(m_axis_tready[EXPRESS]),
    .m_axis_express_tdata(m_axis_tdata[EXPRESS]),
    .m_axis_express_tkeep(m_axis_tkeep[EXPRESS]),
    .m_axis_express_tlast(m_axis_tlast[EXPRESS]),
    .m_axis_preemptable_tvalid(m_axis_tvalid[PREEMPTABLE]),
    .m_axis_preemptable_tready(m_axis_tready[PREEMPTABLE]),
    .m_axis_preemptable_tdata(m_axis_tdata[PREEMPTABLE]),
    .m_axis_preemptable_tkeep(m_axis_tkeep[PREEMPTABLE]),
    .m_axis_preemptable_tlast(m_axis_tlast[PREEMPTABLE]),
    .preempt_hold(preempt_hold),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr)
  );

  // MAC MERGE SUBLAYER AND MACS
  logic merge_preemption;

  mlw_tas_mac_merge u_merge (
    .clk(clk),
    .rst_n(rst_n),
    .cycle(cycle),
    .preemption_enable(merge_preemption),
    .preempt_hold(preempt_hold),
    .express_tvalid(m_axis_tvalid[EXPRESS]),
    .express_tready(m_axis_tready[EXPRESS]),
    .express_tkeep(m_axis_tkeep[EXPRESS]),
    .express_tlast(m_axis_tlast[EXPRESS]),
    .preemptable_tvalid(m_axis_tvalid[PREEMPTABLE]),
    .preemptable_tready(m_axis_tready[PREEMPTABLE]),
    .preemptable_tkeep(m_axis_tkeep[PREEMPTABLE]),
    .preemptable_tlast(m_axis_tlast[PREEMPTABLE])
  );

  // STREAM AND APB CHECKERS
  int unused_stall[STREAMS];

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_checker
    mlw_axis_checker #(
      .USER_W(TUSER_W),
      .BLOCK_IS_MASTER(1'b0)
    ) u_checker (
      .clk(clk),
      .port(c),
      .rst_n(rst_n),
      .in_reset(in_reset),
      .armed(armed),
      .cycle(cycle),
      .tvalid(s_axis_tvalid[c]),
      .tready(s_axis_tready[c]),
      .tdata(s_axis_tdata[c]),
      .tkeep(s_axis_tkeep[c]),
      .tlast(s_axis_tlast[c]),
      .tuser(s_axis_tuser[c]),
      .peak_stall(unused_stall[c])
    );
  end

  for (genvar m = 0; m < 2; m++) begin : g_mac_checker
    mlw_axis_checker #(
      .USER_W(1),
      .BLOCK_IS_MASTER(1'b1)
    ) u_checker (
      .clk(clk),
      .port(NUM_CLASSES + m),
      .rst_n(rst_n),
      .in_reset(in_reset),
      .armed(armed),
      .cycle(cycle),
      .tvalid(m_axis_tvalid[m]),
      .tready(m_axis_tready[m]),
      .tdata(m_axis_tdata[m]),
      .tkeep(m_axis_tkeep[m]),
      .tlast(m_axis_tlast[m]),
      .tuser(1'b0),
      .peak_stall(unused_stall[NUM_CLASSES+m])
    );
  end

  mlw_apb_master u_apb (
    .clk(clk),
    .cycle(cycle),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr)
  );

  mlw_apb_checker u_apb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_reset(in_reset),
    .armed(armed),
    .cycle(cycle),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr),
    .prdata(prdata)
  );

  // TESTBENCH STATE
  mlw_tas_model model;
  mlw_random rng;
  int seed;
  string test;
  longint watchdog_limit;
  int epoch;

  // Sources, one per class
  tas_frame waiting[NUM_CLASSES][$];
  tas_frame offered[NUM_CLASSES];
  int offered_beat[NUM_CLASSES];
  bit offered_waited[NUM_CLASSES];  // counted in GUARD_BAND_WAITS
  int source_gap[NUM_CLASSES];
  int gap_percent;
  int next_seq[NUM_CLASSES];
  tas_frame frames[$];

  // Frame in progress on each MAC, and the start the model expects for the next cycle
  tas_frame on_mac[2];
  int receive_beat[2];
  int expected_start[2];
  longint decided_busy[2];  // busy time in ns that judged the starts of the last cycle

  // Counter reads
  longint read_expected;  // the model's value in the setup cycle of the last counter read
  longint read_setup_cycle;
  longint apb_setup_cycle;  // of the last transfer
  bit counter_sweep;  // the test compares its counter reads itself

  // COVER COUNTS
  longint cover_guard_band_edge;  // a frame started with at most 64 ns to spare
  longint cover_preemptable_no_guard;  // a preemptable frame started past its guard band
  longint cover_guard_band_wait;  // a frame held back by the guard band with its gate open
  longint cover_hold_blocked;  // a preemptable head waited on hold with its gate open
  longint cover_blackout;  // a head waited while a change time was computed
  longint cover_both_start;  // both MACs started frames in one cycle
  longint cover_first_cycle_beat;
  longint cover_first_cycle_apb;
  longint cover_both_macs;  // express and preemptable frames on the wire together
  longint cover_length_mismatch;
  longint cover_entry_over;  // a head waited while the running entry was already over
  longint cover_across_entries;  // a guarded frame started that runs past its entry's end
  longint cover_across_wrap;  // the same past the cycle end
  longint cover_across_change;  // the same past a known change time
  longint steps_settled;
  longint busy_admitted;
  longint busy_refused;
  longint armed_step;  // a step of time_ns for the schedule step of the next CONFIG_CHANGE write
  longint frames_started;
  longint frames_delivered;
  longint bytes_delivered;

  function automatic string mac_name(int m);
    return (m == PREEMPTABLE) ? "preemptable" : "express";
  endfunction

  function automatic bit class_in_progress(int c);
    for (int m = 0; m < 2; m++) if (on_mac[m] != null && on_mac[m].class_id == c) return 1'b1;
    return 1'b0;
  endfunction

  // SELECTION IN CYCLE N
  // The model's start for every free MAC, and the guard-band waits and cover counts of the cycle
  function automatic void decide(longint n);
    for (int m = 0; m < 2; m++) expected_start[m] = -1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      tas_frame f = offered[c];
      int m;
      if (!s_axis_tvalid[c] || f == null || offered_beat[c] != 0 || class_in_progress(c)) continue;
      m = model.preemptable(c) ? PREEMPTABLE : EXPRESS;
      if (model.gate_open(c, n) && !model.guard_band_admits(c, f.stated_length, n)) begin
        cover_guard_band_wait++;
        if (!offered_waited[c]) model.count_event(TAS_REG_GUARD_BAND_WAITS, c, n);
        offered_waited[c] = 1'b1;
      end
      if (model.preemptable(c) && model.hold_output(n) && model.gate_open(c, n)) cover_hold_blocked++;
      if (model.deciding(n).blackout) cover_blackout++;
      if (model.deciding(n).valid && model.deciding(n).over && on_mac[m] == null) cover_entry_over++;
      if (on_mac[m] == null && model.eligible(c, f.stated_length, n)) expected_start[m] = c;
    end
    if (!model.preemption_enable && expected_start[EXPRESS] >= 0) expected_start[PREEMPTABLE] = -1;
    if (expected_start[EXPRESS] >= 0 && expected_start[PREEMPTABLE] >= 0) cover_both_start++;
    for (int m = 0; m < 2; m++) if (expected_start[m] >= 0) cover_start(m, expected_start[m], n);
    for (int m = 0; m < 2; m++) decided_busy[m] = model.busy_ns(m);
    model.end_cycle(start_length(EXPRESS), start_length(PREEMPTABLE));
  endfunction

  function automatic void cover_start(int m, int c, longint n);
    tas_step_t s = model.deciding(n);
    longint need = wire_time_ns(offered[c].stated_length) + model.busy_ns(m);
    longint spare = s.open_time[c] - need;
    bit guarded = !(m == PREEMPTABLE && model.preemption_enable && s.next_hold);
    if (s.open_time[c] < OPEN_UNLIMITED) begin
      if (guarded && spare <= 64) cover_guard_band_edge++;
      if (!guarded && spare < 0) cover_preemptable_no_guard++;
      if (guarded && s.valid && need > s.entry_left) cover_across_entries++;
      if (guarded && s.valid && need > s.cycle_left) cover_across_wrap++;
      if (guarded && need > s.change_left) cover_across_change++;
    end
  endfunction

  function automatic int start_length(int m);
    return (expected_start[m] >= 0) ? offered[expected_start[m]].stated_length : -1;
  endfunction

  // A start decided in cycle n - 1 shows as the class's first beat on the MAC in cycle n
  function automatic void check_starts(longint n);
    for (int m = 0; m < 2; m++) begin
      int c = expected_start[m];
      if (c < 0) begin
        if (on_mac[m] == null && m_axis_tvalid[m]) begin
          fail($sformatf("%s MAC: tvalid at cycle %0d (time %0d ns) with no start due, %s",
                         mac_name(m), n, model.now, wait_reason(m, n - 1)));
        end
        continue;
      end
      if (!m_axis_tvalid[m] ||
          m_axis_tdata[m] != tas_payload::beat(c, offered[c].seq, offered[c].length, 0)) begin
        fail($sformatf(
             "%s MAC: class %0d frame %0d (%0d bytes) was due to start at cycle %0d (time %0d ns), tvalid %0b tdata %016h",
             mac_name(m), c, offered[c].seq, offered[c].stated_length, n - 1, model.now,
             m_axis_tvalid[m], m_axis_tdata[m]));
      end
      start_frame(m, c, n);
    end
  endfunction

  // Why the highest offered head of MAC m did not start in cycle n
  function automatic string wait_reason(int m, longint n);
    tas_step_t s = model.deciding(n);
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      tas_frame f = offered[c];
      string head;
      longint need;
      if (f == null || offered_beat[c] != 0) continue;
      if ((model.preemptable(c) ? PREEMPTABLE : EXPRESS) != m) continue;
      head = $sformatf("class %0d frame %0d", c, f.seq);
      need = wire_time_ns(f.stated_length);
      if (!s.gates[c]) return {head, " waits for its gate"};
      if (s.blackout) return {head, " waits for the change time"};
      if (model.preemptable(c) && model.hold_output(n)) return {head, " waits under hold"};
      if (s.open_time[c] < OPEN_UNLIMITED && need + decided_busy[m] > s.open_time[c]) begin
        return $sformatf("%s waits for the guard band, W(L) %0d ns + B %0d ns > open time %0d ns",
                         head, need, decided_busy[m], s.open_time[c]);
      end
    end
    return "no offered head may start";
  endfunction

  function automatic void start_frame(int m, int c, longint n);
    tas_frame f = offered[c];
    f.started = 1'b1;
    f.start_cycle = n - 1;
    f.preemptable = (m == PREEMPTABLE);
    on_mac[m] = f;
    receive_beat[m] = 0;
    u_merge.expect_frame(m, f.length);
    frames_started++;
  endfunction

  // The block is a stream switch: a class sees its MAC's tready while it has a frame there
  function automatic void check_switch();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic ready = 1'b0;
      for (int m = 0; m < 2; m++) begin
        if (on_mac[m] != null && on_mac[m].class_id == c) ready = m_axis_tready[m];
      end
      if (s_axis_tready[c] !== ready) begin
        fail($sformatf("class %0d: tready %0b at cycle %0d, the stream switch gives %0b", c,
                       s_axis_tready[c], cycle, ready));
      end
    end
  endfunction

  // FRAME CHECKS AT THE MACS
  function automatic void mac_beat(int m, logic [63:0] data, logic [7:0] keep, logic last);
    tas_frame f = on_mac[m];
    int bytes;
    logic [63:0] sent;
    if (f == null) fail($sformatf("%s MAC: beat taken at cycle %0d with no frame in progress",
                                  mac_name(m), cycle));
    bytes = f.length - 8 * receive_beat[m];
    if (keep != beat_keep(f.length, receive_beat[m]) || last != (bytes <= 8)) begin
      fail($sformatf(
           "class %0d frame %0d beat %0d: tkeep %02h tlast %0b, %0d bytes long", f.class_id, f.seq,
           receive_beat[m], keep, last, f.length));
    end
    sent = tas_payload::beat(f.class_id, f.seq, f.length, receive_beat[m]);
    for (int i = 0; i < 8; i++) begin
      if (keep[i] && data[8*i+:8] != sent[8*i+:8]) begin
        fail($sformatf("class %0d frame %0d beat %0d byte %0d: %02h, sent %02h", f.class_id, f.seq,
                       receive_beat[m], i, data[8*i+:8], sent[8*i+:8]));
      end
    end
    receive_beat[m]++;
    if (last) begin
      f.delivered = 1'b1;
      frames_delivered++;
      bytes_delivered += f.length;
      model.count_event(TAS_REG_TX_FRAMES, f.class_id, cycle);
    end
  endfunction

  // SOURCES
  function automatic tas_frame make_frame(int c, int length, int stated);
    tas_frame f = new();
    f.class_id = c;
    f.seq = next_seq[c]++;
    f.length = length;
    f.stated_length = stated;
    f.epoch = epoch;
    frames.push_back(f);
    waiting[c].push_back(f);
    return f;
  endfunction

  function automatic void drive_source(int c);
    tas_frame f;
    if (offered[c] == null && source_gap[c] > 0) source_gap[c]--;
    if (offered[c] == null && source_gap[c] == 0 && waiting[c].size() != 0 &&
        waiting[c][0].offer_cycle <= cycle + 1) begin
      offered[c] = waiting[c].pop_front();
      offered_beat[c] = 0;
      offered_waited[c] = 1'b0;
    end
    f = offered[c];
    if (f == null) begin
      s_axis_tvalid[c] <= 1'b0;
      s_axis_tdata[c] <= 'x;
      s_axis_tkeep[c] <= 'x;
      s_axis_tlast[c] <= 'x;
      s_axis_tuser[c] <= 'x;
      return;
    end
    s_axis_tvalid[c] <= 1'b1;
    s_axis_tdata[c] <= tas_payload::beat(c, f.seq, f.length, offered_beat[c]);
    s_axis_tkeep[c] <= beat_keep(f.length, offered_beat[c]);
    s_axis_tlast[c] <= 8 * (offered_beat[c] + 1) >= f.length;

    // Later beats carry bits that the block must ignore, held while the beat waits
    s_axis_tuser[c] <= (offered_beat[c] == 0) ? TUSER_W'(f.stated_length) :
        TUSER_W'(f.seq * 97 + offered_beat[c] * 13);
  endfunction

  function automatic void class_beat(int c);
    tas_frame f = offered[c];
    if (f == null) fail($sformatf("class %0d: beat taken with no frame offered", c));
    offered_beat[c]++;
    if (s_axis_tlast[c]) begin
      if (f.length != f.stated_length) begin
        model.count_event(TAS_REG_LENGTH_MISMATCH, c, cycle);
        cover_length_mismatch++;
      end
      offered[c] = null;
      if (gap_percent > 0 && rng.chance(gap_percent)) source_gap[c] = rng.range(1, 200);
    end
  endfunction

  // RESET OF THE CLIENT LOGIC
  // Frames the block had started are lost with it. A frame cut at a class port is dropped there.
  function automatic void reset_clients();
    epoch++;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (offered[c] != null && offered_beat[c] != 0) offered[c].cut = 1'b1;
      else if (offered[c] != null) waiting[c].push_front(offered[c]);
      offered[c] = null;
      source_gap[c] = 0;
    end
    for (int m = 0; m < 2; m++) begin
      if (on_mac[m] != null && !on_mac[m].delivered) on_mac[m].cut = 1'b1;
      on_mac[m] = null;
      expected_start[m] = -1;
    end
    model.reset();
  endfunction

  // MONITOR
  // Everything is sampled at the rising edge that ends cycle n. The checks of the cycle come
  // first, then the register writes that complete in it and the early writes that complete in
  // cycle n + 1, then the schedule step on T(n).
  function automatic void monitor();
    longint n = cycle;
    bit free_after[2];

    // Counter reads show the events of the cycles before their setup cycle
    if (psel && !penable) begin
      apb_setup_cycle = n;
      if (!pwrite && model.counter_address(int'(paddr) & 'hFFFC)) begin
        read_expected = model.counter_read(int'(paddr) & 'hFFFC);
        read_setup_cycle = n;
      end
    end

    if (preempt_hold !== model.hold_output(n)) begin
      fail($sformatf(
           "preempt_hold %0b at cycle %0d, the step on T(%0d) gives %0b", preempt_hold, n,
           n - STEP_DELAY, model.hold_output(n)));
    end
    check_starts(n);
    check_switch();
    if (u_merge.mid_frame(EXPRESS) && u_merge.mid_frame(PREEMPTABLE)) cover_both_macs++;

    // Beats at the class ports and the MACs
    for (int m = 0; m < 2; m++) begin
      free_after[m] = 1'b0;
      if (m_axis_tvalid[m] && m_axis_tready[m]) begin
        mac_beat(m, m_axis_tdata[m], m_axis_tkeep[m], m_axis_tlast[m]);
        free_after[m] = m_axis_tlast[m];
      end
    end
    decide(n);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (s_axis_tvalid[c] && s_axis_tready[c]) class_beat(c);
    end
    for (int m = 0; m < 2; m++) if (free_after[m]) on_mac[m] = null;

    apb_monitor(n);
    model.step(n, longint'(time_ns));

    // The write completes two cycles after its setup phase, so the step is planned for the edge
    // before it and lands in the same schedule step as the write
    if (armed_step != 0 && psel && !penable && pwrite && (int'(paddr) & 'hFFFC) == TAS_REG_CONFIG_CHANGE)
        begin
      u_time.step_at(n + 1, armed_step);
      armed_step = 0;
    end
  endfunction

  function automatic void apb_monitor(longint n);
    int addr = int'(paddr) & 'hFFFC;

    // An early write is in its first access cycle here and completes in cycle n + 1
    if (psel && penable && pwrite && apb_setup_cycle == n - 1 && model.early_write(addr)) begin
      model.write_register(addr, pwdata, n + 1, longint'(time_ns));
    end

    if (!(psel && penable && pready)) return;
    if (pwrite && model.writable(addr) && pslverr != model.write_refused(addr, pwdata)) begin
      fail($sformatf("APB write of %08h to %04h at cycle %0d: PSLVERR %0b, expected %0b", pwdata,
                     addr, n, pslverr, model.write_refused(addr, pwdata)));
    end
    if (!pwrite && !pslverr && !counter_sweep && model.counter_address(addr) &&
        prdata != 32'(read_expected)) begin
      fail($sformatf("APB read of %04h set up in cycle %0d: %0d, the model gives %0d", addr,
                     read_setup_cycle, prdata, read_expected));
    end
    if (pwrite && !pslverr && !model.early_write(addr)) begin
      model.write_register(addr, pwdata, n, longint'(time_ns));
      if (addr == TAS_REG_CONTROL) merge_preemption <= pwdata[1];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_clients();
      merge_preemption <= 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) s_axis_tvalid[c] <= 1'b0;
    end else if (in_reset) begin
      for (int c = 0; c < NUM_CLASSES; c++) drive_source(c);
      if (reset_edges == 2) begin
        for (int c = 0; c < NUM_CLASSES; c++) if (offered[c] != null) cover_first_cycle_beat++;
      end
    end else begin
      monitor();
      for (int c = 0; c < NUM_CLASSES; c++) drive_source(c);
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > watchdog_limit) fail($sformatf("watchdog expired at cycle %0d", cycle));
  end

  // TIME STEPS
  // The entry of the oper list that holds time t on the lattice of its cycles
  function automatic int lattice_entry(longint t);
    longint offset = t - cycle_start_before(model.oper_base_time, model.oper_cycle_time, t);
    for (int i = 0; i < model.oper_times.last; i++) begin
      if (offset < model.oper_times.duration[i]) return i;
      offset -= model.oper_times.duration[i];
    end
    return model.oper_times.last;
  endfunction

  // Keep short frames waiting on every class, so that the gates are checked at every opening
  function automatic void top_up_classes();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (waiting[c].size() < 2) begin
        int length = rng.range(60, 150);
        void'(make_frame(c, length, length));
      end
    end
  endfunction

  // Apply a step now and return the first cycle whose time holds it
  task automatic apply_step(longint delta, output longint step_cycle);
    top_up_classes();
    u_time.step_time(delta);
    repeat (3) @(posedge clk);
    step_cycle = u_time.last_step_cycle;
  endtask

  task automatic apply_landing(longint t, output longint step_cycle);
    top_up_classes();
    u_time.step_to(t);
    repeat (3) @(posedge clk);
    step_cycle = u_time.last_step_cycle;
  endtask

  // Within the settle bound of a step seen at step_cycle, or of a switch after it, the step three
  // cycles before the bound must run the entry that holds its time, and STATUS must show it
  task automatic check_settled(longint step_cycle, string what);
    longint switches = model.switches;
    longint deadline = step_cycle + SETTLE_CYCLES + SETTLE_PER_ENTRY * model.oper_length;
    tas_step_t s;
    int status;
    int first;
    int last;
    while (cycle < deadline) begin
      @(posedge clk);
      if (model.switches != switches) begin
        switches = model.switches;
        deadline = cycle + SETTLE_CYCLES + SETTLE_PER_ENTRY * model.oper_length;
      end
    end
    s = model.steps[deadline-STEP_DELAY];
    if (!s.valid || s.realigning || s.index != lattice_entry(s.step_time) ||
        s.cycle_start != cycle_start_before(model.oper_base_time, model.oper_cycle_time, s.step_time)) begin
      fail($sformatf(
           "%s: at cycle %0d (time %0d ns) the model runs entry %0d of the cycle at %0d%s, the time is in entry %0d of the cycle at %0d",
           what, deadline - STEP_DELAY, s.step_time, s.index, s.cycle_start,
           s.realigning ? " and realigns" : "", lattice_entry(s.step_time),
           cycle_start_before(model.oper_base_time, model.oper_cycle_time, s.step_time)));
    end
    first = lattice_entry(longint'(time_ns) - 100);
    read_register(TAS_REG_STATUS, status);
    last = lattice_entry(longint'(time_ns));
    if (!status[0] || !(status[15:8] inside {first, last})) begin
      fail($sformatf("%s: STATUS %08h at cycle %0d, the time is in entry %0d", what, status,
                     cycle, last));
    end
    steps_settled++;
  endtask

  // APB ACCESS
  // One process runs every transfer and the tests wait for it, in the same time step as a direct
  // call. The transfer task is then expanded once instead of at each access, which keeps the C++
  // of the test process small enough to compile quickly.
  bit apb_request_write;
  int apb_request_addr;
  int apb_request_data;
  int apb_read_data;
  bit apb_error;
  longint apb_requests;
  longint apb_completions;

  initial begin
    apb_requests = 0;
    apb_completions = 0;
    forever begin
      wait (apb_requests != apb_completions);
      u_apb.transfer(apb_request_write, apb_request_addr, apb_request_data, apb_read_data,
                     apb_error);
      apb_completions++;
    end
  end

  task automatic apb_access(input bit write, input int addr, input int data, output int read_data,
                            output bit error);
    apb_request_write = write;
    apb_request_addr = addr;
    apb_request_data = data;
    apb_requests++;
    wait (apb_completions == apb_requests);
    read_data = apb_read_data;
    error = apb_error;
  endtask

  task automatic read_register(input int addr, output int data);
    bit error;
    apb_access(1'b0, addr, 0, data, error);
    if (error) fail($sformatf("APB read of %04h returned PSLVERR", addr));
  endtask

  task automatic write_register(input int addr, input int data);
    bit error;
    int unused;
    apb_access(1'b1, addr, data, unused, error);
    if (error) fail($sformatf("APB write of %04h returned PSLVERR", addr));
  endtask

  task automatic expect_read(input int addr, input int expected, input string name);
    int data;
    read_register(addr, data);
    if (data != expected) begin
      fail($sformatf("APB read of %s (%04h): %08h, expected %08h", name, addr, data, expected));
    end
  endtask

  task automatic expect_error(input bit write, input int addr, input string name);
    int data;
    bit error;
    apb_access(write, addr, 'h5A5A_5A5A, data, error);
    if (!error || (!write && data != 0)) begin
      fail($sformatf(
           "APB %s of %s (%04h): PSLVERR %0b data %08h, expected an error", write ? "write" : "read",
           name, addr, error, data));
    end
  endtask

  function automatic int class_register(int c, int offset);
    return TAS_REG_CLASS_BASE + TAS_REG_CLASS_STRIDE * c + offset;
  endfunction

  // GATE CONTROL LISTS
  task automatic write_list(tas_entry_t list[$], longint base, longint cycle_time);
    foreach (list[i]) begin
      write_register(TAS_REG_ADMIN_LIST + 8 * i, int'(list[i].gates) | (int'(list[i].operation) << 8));
      write_register(TAS_REG_ADMIN_LIST + 8 * i + 4, int'(list[i].interval));
    end
    write_register(TAS_REG_ADMIN_BASE_TIME, int'(base[31:0]));
    write_register(TAS_REG_ADMIN_BASE_TIME + 4, int'(base[63:32]));
    write_register(TAS_REG_ADMIN_CYCLE_TIME, int'(cycle_time));
    write_register(TAS_REG_ADMIN_LIST_LENGTH, list.size());
  endtask

  // Start a change and check the change time once the block has computed it
  task automatic change_list();
    int low;
    int high;
    write_register(TAS_REG_CONFIG_CHANGE, 1);
    if (!model.change_pending) return;
    expect_read(TAS_REG_CONFIG_CHANGE, 1, "CONFIG_CHANGE while pending");
    while (cycle < model.change_time_visible) @(posedge clk);
    read_register(TAS_REG_CONFIG_CHANGE_TIME, low);
    read_register(TAS_REG_CONFIG_CHANGE_TIME + 4, high);
    if ({high, low} != model.change_time) begin
      fail($sformatf(
           "CONFIG_CHANGE_TIME %0d, the admin base time and cycle time give %0d",
           {high, low}, model.change_time));
    end
  endtask

  // The switch comes at the first step at or after the change time
  task automatic wait_change_done();
    longint deadline = cycle + 200 + (model.change_time - longint'(time_ns)) / 15;
    while (model.change_pending) begin
      if (cycle > deadline) fail("the list change did not happen by its change time");
      @(posedge clk);
    end
  endtask

  function automatic tas_entry_t random_entry(int unsigned open_percent, longint interval,
                                              int hold_percent);
    tas_entry_t e;
    e.gates = 0;
    for (int c = 0; c < NUM_CLASSES; c++) if (rng.chance(open_percent)) e.gates |= 1 << c;
    e.interval = interval;
    e.operation = OP_SET_GATE_STATES;
    if (rng.chance(hold_percent)) e.operation = rng.chance(50) ? OP_SET_AND_HOLD : OP_SET_AND_RELEASE;
    return e;
  endfunction

  // A list of 2 to LIST_DEPTH entries whose intervals may end short of the cycle time or run past it
  function automatic void random_list(output tas_entry_t list[$], output longint cycle_time,
                                      input int hold_percent);
    int entries = rng.chance(20) ? LIST_DEPTH : rng.range(2, LIST_DEPTH < 12 ? LIST_DEPTH : 12);
    longint mean = rng.chance(50) ? rng.range(150, 800) : rng.range(800, 12_000);
    longint sum = 0;
    list.delete();
    for (int i = 0; i < entries; i++) begin
      tas_entry_t e = random_entry(rng.range(20, 80), rng.range(int'(mean / 2), int'(3 * mean / 2)),
                                   hold_percent);
      list.push_back(e);
      sum += e.interval;
    end
    case (rng.range(0, 3))
      0: cycle_time = sum + rng.range(100, 3000);
      1: cycle_time = sum - list[entries-1].interval / 2;
      default: cycle_time = sum;
    endcase
  endfunction

  // TRAFFIC
  function automatic int random_length();
    case (rng.range(0, 3))
      0: return rng.range(1, 64);
      1: return rng.range(60, 300);
      2: return rng.range(300, 1522);
      default: return rng.range(1, 2048);
    endcase
  endfunction

  task automatic add_frames(int count, int mismatch_percent);
    for (int i = 0; i < count; i++) begin
      int c = rng.range(0, NUM_CLASSES - 1);
      int length = random_length();
      int stated = length;
      if (rng.chance(mismatch_percent)) stated = rng.range(1, 2048);
      void'(make_frame(c, length, stated));
    end
  endtask

  function automatic int frames_left();
    int count = 0;
    foreach (frames[i]) if (!frames[i].delivered && !frames[i].cut) count++;
    return count;
  endfunction

  // Open every gate and wait until every frame is out
  task automatic drain(longint limit);
    longint deadline = cycle + limit;
    write_register(TAS_REG_CONTROL, 0);
    while (frames_left() != 0) begin
      if (cycle > deadline) begin
        foreach (frames[i]) begin
          if (!frames[i].delivered && !frames[i].cut) begin
            fail($sformatf(
                 "drain: %0d frames not delivered, the first class %0d frame %0d (%0d bytes, started %0b)",
                 frames_left(), frames[i].class_id, frames[i].seq, frames[i].length,
                 frames[i].started));
          end
        end
      end
      repeat (64) @(posedge clk);
    end
    repeat (32) @(posedge clk);
  endtask

  task automatic check_counters();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      expect_read(class_register(c, TAS_REG_TX_FRAMES), int'(model.counter(TAS_REG_TX_FRAMES, c)),
                  $sformatf("TX_FRAMES[%0d]", c));
      expect_read(class_register(c, TAS_REG_LENGTH_MISMATCH),
                  int'(model.counter(TAS_REG_LENGTH_MISMATCH, c)), $sformatf(
                  "LENGTH_MISMATCH[%0d]", c));
      expect_read(class_register(c, TAS_REG_GUARD_BAND_WAITS),
                  int'(model.counter(TAS_REG_GUARD_BAND_WAITS, c)), $sformatf(
                  "GUARD_BAND_WAITS[%0d]", c));
    end
  endtask

  task automatic finish_test();
    if (frames_left() != 0) fail($sformatf("%0d frames never left", frames_left()));
    figure("frames started and delivered", $sformatf(
           "%0d and %0d, %0d bytes", frames_started, frames_delivered, bytes_delivered));
    figure("wire bytes, express and preemptable MAC", $sformatf(
           "%0d and %0d", u_merge.busy_bytes[EXPRESS], u_merge.busy_bytes[PREEMPTABLE]));
    figure("list switches and realignments", $sformatf(
           "%0d and %0d", model.switches, model.realignments));
    figure("cover counts", $sformatf(
           "guard band edge %0d, preemptable past guard band %0d, guard band wait %0d, hold blocking %0d, blackout %0d, both start %0d, both MACs busy %0d, length mismatch %0d, first-cycle beat %0d, first-cycle APB %0d, entry over %0d, across entries %0d, across the wrap %0d, across a change %0d",
           cover_guard_band_edge, cover_preemptable_no_guard, cover_guard_band_wait,
           cover_hold_blocked, cover_blackout, cover_both_start, cover_both_macs,
           cover_length_mismatch, cover_first_cycle_beat, cover_first_cycle_apb,
           cover_entry_over, cover_across_entries, cover_across_wrap, cover_across_change));
    figure("MAC merge cuts, for express and for hold", $sformatf(
           "%0d and %0d", u_merge.preemptions, u_merge.hold_cuts));
    figure("holds met in a fragment below 60 bytes and in the last 60 bytes", $sformatf(
           "%0d and %0d", u_merge.hold_deferred, u_merge.hold_in_tail));
    figure("longest express wait behind a preemptable fragment", $sformatf(
           "%0d byte times", u_merge.longest_express_wait));
    $display("RESULT %s PASS", test_name);
    $finish;
  endtask

  task automatic require_cover(string name, longint count);
    if (count == 0) fail($sformatf("cover point %s was not hit", name));
  endtask

  // RESET
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // TESTS
  // Random lists, lengths and preemption settings, with list changes while traffic runs
  task automatic test_random_lists(int rounds, int hold_percent, bit preemption);
    tas_entry_t list[$];
    longint cycle_time;
    longint base;
    gap_percent = 30;
    for (int round = 0; round < rounds; round++) begin
      int unsigned preemptable = preemption ? rng.range(0, (1 << NUM_CLASSES) - 1) : 0;
      random_list(list, cycle_time, hold_percent);
      write_register(TAS_REG_FRAME_PREEMPTION, preemptable);
      write_register(TAS_REG_HOLD_ADVANCE, rng.chance(50) ? 0 : rng.range(1, 400));
      write_register(TAS_REG_RELEASE_ADVANCE, rng.chance(50) ? 0 : rng.range(1, 400));

      // Base times in the past and in the future
      if (rng.chance(50)) base = longint'(time_ns) + rng.range(20_000, 60_000);
      else base = longint'(time_ns) - longint'(rng.range(0, 10)) * cycle_time - rng.range(0, 5000);
      write_list(list, base, cycle_time);
      write_register(TAS_REG_CONTROL, {30'd0, preemption && rng.chance(70), 1'b1});
      change_list();
      wait_change_done();
      add_frames(rng.range(60, 160), 0);
      repeat (rng.range(20_000, 40_000)) @(posedge clk);
    end
    drain(400_000);
    check_counters();
    finish_test();
  endtask

  // Directed list changes: the change time for base times ahead, behind and on a cycle start
  task automatic test_list_change();
    tas_entry_t list[$];
    longint base;
    gap_percent = 0;
    for (int round = 0; round < 6; round++) begin
      longint cycle_time = 2_000 + 1_000 * round;
      list.delete();
      list.push_back('{OP_SET_GATE_STATES, 1 << round, 700});
      list.push_back('{OP_SET_GATE_STATES, (1 << NUM_CLASSES) - 1, 600});
      list.push_back('{OP_SET_GATE_STATES, 0, 500});
      case (round % 3)
        0: base = longint'(time_ns) + 30_000 + round;
        1: base = longint'(time_ns) - 7 * cycle_time - 123;
        default: base = longint'(time_ns) - 400 * cycle_time - 17;
      endcase
      write_list(list, base, cycle_time);
      write_register(TAS_REG_CONTROL, 1);
      change_list();

      // A frame of every class waits for its gate across the change
      for (int c = 0; c < NUM_CLASSES; c++) void'(make_frame(c, 64 + 64 * c, 64 + 64 * c));
      wait_change_done();
      repeat (4000) @(posedge clk);
    end
    drain(100_000);
    check_counters();
    finish_test();
  endtask

  // Hold and release around hold entries, with preemptable frames queued
  task automatic test_hold_release();
    tas_entry_t list[$];
    longint cycle_time;
    gap_percent = 10;
    list.push_back('{OP_SET_AND_RELEASE, 'hFF, 3000});
    list.push_back('{OP_SET_AND_HOLD, 'h80, 1500});
    list.push_back('{OP_SET_GATE_STATES, 'hC0, 1000});
    list.push_back('{OP_SET_AND_RELEASE, 'h3F, 2500});
    cycle_time = 8000;
    write_register(TAS_REG_FRAME_PREEMPTION, 'h3F);
    write_register(TAS_REG_HOLD_ADVANCE, 200);
    write_register(TAS_REG_RELEASE_ADVANCE, 100);
    write_list(list, longint'(time_ns) + 20_000, cycle_time);
    write_register(TAS_REG_CONTROL, 3);
    change_list();
    wait_change_done();
    add_frames(400, 0);
    repeat (80_000) @(posedge clk);
    require_cover("hold blocking a preemptable head", cover_hold_blocked);
    drain(200_000);
    check_counters();
    finish_test();
  endtask

  // Frames offered with their wire time close to the open time left, on both sides of it
  task automatic test_guard_band_edge();
    tas_entry_t list[$];
    longint open;
    longint target;
    longint k;
    int length;
    gap_percent = 0;
    list.push_back('{OP_SET_GATE_STATES, 'h01, 20_000});
    list.push_back('{OP_SET_GATE_STATES, 'h00, 5_000});
    write_list(list, longint'(time_ns) + 10_000, 25_000);
    write_register(TAS_REG_CONTROL, 1);
    change_list();
    wait_change_done();
    for (int i = 0; i < 80; i++) begin
      // Wait for a random point of the window with the link idle, so that no frame is cut to
      // the largest length and the busy time does not eat the aim
      target = rng.range(3000, 16000);
      do begin
        @(posedge clk);
        void'(model.steps.last(k));
      end while (!(model.steps[k].gates[0] && model.steps[k].open_time[0] inside {[3000 : target]} &&
                   model.busy[EXPRESS] == 0));

      // The first beat is offered so that the block decides on the step before step k
      open = model.steps[k].open_time[0] + 16;
      length = int'(open / 8) - WIRE_EXTRA_BYTES + rng.range(-4, 4);
      void'(make_frame(0, length, length));
      while (frames_left() != 0) @(posedge clk);
      repeat (rng.range(0, 400)) @(posedge clk);
    end
    drain(100_000);
    require_cover("guard band edge", cover_guard_band_edge);
    check_counters();
    finish_test();
  endtask

  // Steps of time_ns forward and backward under a running list
  task automatic test_time_steps();
    tas_entry_t list[$];
    longint cycle_time;
    gap_percent = 20;
    random_list(list, cycle_time, 0);
    write_list(list, longint'(time_ns) + 10_000, cycle_time);
    write_register(TAS_REG_CONTROL, 1);
    change_list();
    wait_change_done();
    add_frames(200, 0);
    for (int i = 0; i < 20; i++) begin
      repeat (rng.range(1000, 4000)) @(posedge clk);
      u_time.step_time(rng.chance(50) ? longint'(rng.range(1, 3 * int'(cycle_time))) :
                       -longint'(rng.range(1, 2 * int'(cycle_time))));
    end
    drain(200_000);
    check_counters();
    finish_test();
  endtask

  // Two steps back by ten cycle times, the second while the first realignment runs
  task automatic test_double_step_back();
    tas_entry_t list[$];
    longint cycle_time = 10_000;
    longint step_cycle;
    longint limit;
    tas_frame probe;
    gap_percent = 0;
    list.push_back('{OP_SET_GATE_STATES, 'h80, 2_000});
    list.push_back('{OP_SET_GATE_STATES, 'h7F, 8_000});
    // A base time far back keeps every step above it
    write_list(list, longint'(time_ns) - 1_000 * cycle_time - 321, cycle_time);
    write_register(TAS_REG_CONTROL, 1);
    change_list();
    wait_change_done();

    // The schedule settles within the bound of a single step, because the first realignment holds
    // the engine for at most 47 cycles after the second step. The class 7 window then comes within
    // one cycle time.
    limit = SETTLE_CYCLES + SETTLE_PER_ENTRY * list.size() + (cycle_time * 8 + 124) / 125 + 8;
    for (int round = 0; round < 8; round++) begin
      repeat (rng.range(200, 1500)) @(posedge clk);
      for (int c = 0; c < NUM_CLASSES - 1; c++) begin
        int length = rng.range(60, 400);
        void'(make_frame(c, length, length));
      end
      u_time.step_time(-10 * cycle_time);
      repeat (20) @(posedge clk);
      u_time.step_time(-10 * cycle_time - rng.range(0, int'(cycle_time)));
      @(posedge clk);
      step_cycle = cycle;
      probe = make_frame(NUM_CLASSES - 1, 64, 64);
      while (!probe.started) begin
        if (cycle - step_cycle > limit) begin
          fail($sformatf("no class %0d frame started within %0d cycles of the second step back",
                         NUM_CLASSES - 1, limit));
        end
        @(posedge clk);
      end
    end
    drain(100_000);
    check_counters();
    finish_test();
  endtask

  // A preemptable class needs no guard band while the next event is a hold, and only then
  task automatic test_guard_band_exemption();
    tas_entry_t list[$];
    longint k;
    tas_frame preemptable_frame;
    tas_frame express_frame;
    int target;
    bit exempt;
    gap_percent = 0;
    list.push_back('{OP_SET_AND_RELEASE, 'h03, 6_000});
    list.push_back('{OP_SET_AND_HOLD, 'h80, 2_000});
    list.push_back('{OP_SET_AND_RELEASE, 'h03, 6_000});
    list.push_back('{OP_SET_GATE_STATES, 'h80, 2_000});
    write_register(TAS_REG_FRAME_PREEMPTION, 'h01);
    write_list(list, longint'(time_ns) + 10_000, 16_000);
    write_register(TAS_REG_CONTROL, 3);
    change_list();
    wait_change_done();

    // Round 0 offers before the hold, round 1 before a plain entry, round 2 before the hold
    // with preemption off. Frames of 600 bytes fit a whole window but not the 3 us left.
    for (int round = 0; round < 9; round++) begin
      target = (round % 3 == 1) ? 2 : 0;
      exempt = round % 3 == 0;
      write_register(TAS_REG_CONTROL, (round % 3 == 2) ? 1 : 3);
      do begin
        @(posedge clk);
        void'(model.steps.last(k));
      end while (!(model.steps[k].valid && model.steps[k].index == target &&
                   model.steps[k].open_time[0] inside {[2_500 : 3_500]}));
      preemptable_frame = make_frame(0, 600, 600);
      express_frame = make_frame(1, 600, 600);
      repeat (8) @(posedge clk);
      if (preemptable_frame.started != exempt || express_frame.started) begin
        fail($sformatf(
             "round %0d: class 0 started %0b and class 1 started %0b with 3 us left before %s",
             round, preemptable_frame.started, express_frame.started,
             (target == 0) ? "a hold" : "a plain entry"));
      end
      while (frames_left() != 0) @(posedge clk);
    end
    require_cover("preemptable past guard band", cover_preemptable_no_guard);
    require_cover("guard band wait", cover_guard_band_wait);
    drain(100_000);
    check_counters();
    finish_test();
  endtask

  // A 20 ns entry opens its gate for one step at most, and the entries passed while the schedule
  // catches up after a step forward open none. Class 6 is open in every entry, so only the end of
  // the running entry holds it back.
  task automatic test_entry_over();
    tas_entry_t list[$];
    longint cycle_time = 0;
    int length;
    gap_percent = 0;
    list.push_back('{OP_SET_GATE_STATES, 'h7F, 3_000});
    list.push_back('{OP_SET_GATE_STATES, 'hC0, 20});
    for (int i = 0; i < 5; i++) list.push_back('{OP_SET_GATE_STATES, 'h40 | (1 << i), 400});
    list.push_back('{OP_SET_GATE_STATES, 'h40, 2_000});
    foreach (list[i]) cycle_time += list[i].interval;
    write_list(list, longint'(time_ns) + 10_000, cycle_time);
    write_register(TAS_REG_CONTROL, 1);
    change_list();
    wait_change_done();
    for (int round = 0; round < 24; round++) begin
      for (int i = 0; i < 4; i++) void'(make_frame(6, 64, 64));
      void'(make_frame(7, 64, 64));
      length = rng.range(60, 300);
      void'(make_frame(rng.range(0, 5), length, length));
      repeat (rng.range(300, 900)) @(posedge clk);
      u_time.step_time(rng.range(500, 4_000));
    end
    foreach (frames[i]) begin
      if (frames[i].class_id == 7 && frames[i].started) begin
        fail($sformatf("class 7 frame %0d started from its entry of 20 ns",
                       frames[i].seq));
      end
    end
    require_cover("entry over", cover_entry_over);
    drain(100_000);
    check_counters();
    finish_test();
  endtask

  // Holds that meet a preemptable fragment before its 60th byte, in the middle and in the last
  // 60 bytes of the frame, with express frames cutting fragments as well
  task automatic test_fragment_hold();
    tas_entry_t list[$];
    gap_percent = 0;
    list.push_back('{OP_SET_AND_RELEASE, 'hFF, 4_000});
    list.push_back('{OP_SET_AND_HOLD, 'h80, 1_000});
    write_register(TAS_REG_FRAME_PREEMPTION, 'h7F);
    write_register(TAS_REG_HOLD_ADVANCE, 150);
    write_list(list, longint'(time_ns) + 10_000, 5_000);
    write_register(TAS_REG_CONTROL, 3);
    change_list();
    wait_change_done();
    for (int round = 0; round < 40; round++) begin
      for (int i = 0; i < 6; i++) begin
        int length = rng.range(100, 500);
        void'(make_frame(rng.range(0, 6), length, length));
      end
      if (rng.chance(50)) void'(make_frame(7, 64, 64));
      write_register(TAS_REG_HOLD_ADVANCE, (round % 2 == 0) ? 900 : 150);
      repeat (rng.range(400, 1_200)) @(posedge clk);
    end
    require_cover("hold before the 60th byte of a fragment", u_merge.hold_deferred);
    require_cover("hold in the last 60 bytes of a frame", u_merge.hold_in_tail);
    require_cover("fragment cut for a hold", u_merge.hold_cuts);
    require_cover("fragment cut for an express frame", u_merge.preemptions);
    drain(200_000);
    check_counters();
    finish_test();
  endtask

  // Steps of one clock cycle, one cycle time and ten cycle times, forward and back: in the middle
  // of the list, at and around its base time, and while a change is pending, computing or waiting
  // for the engine. Every step must settle within the bound.
  task automatic test_step_sizes();
    tas_entry_t list[$];
    longint cycle_time = 8_000;
    longint base;
    longint sizes[$];
    longint step_cycle;
    gap_percent = 10;
    list.push_back('{OP_SET_GATE_STATES, 'h81, 2_000});
    list.push_back('{OP_SET_GATE_STATES, 'h42, 1_500});
    list.push_back('{OP_SET_GATE_STATES, 'h24, 2_500});
    list.push_back('{OP_SET_GATE_STATES, 'h18, 2_000});
    sizes = '{16, cycle_time, 10 * cycle_time};
    base = longint'(time_ns) + 20_000;
    write_list(list, base, cycle_time);
    write_register(TAS_REG_CONTROL, 1);
    change_list();
    wait_change_done();

    // The scenarios loop over a queue, so that Verilator does not unroll them
    for (int scenario = 0; scenario < 2 * sizes.size(); scenario++) begin
      int direction = (scenario % 2 == 0) ? -1 : 1;
      longint delta = direction * sizes[scenario/2];
      string name = $sformatf("step of %0d ns", delta);

      // In the middle of the list
      repeat (rng.range(200, 2_000)) @(posedge clk);
      apply_step(delta, step_cycle);
      check_settled(step_cycle, {name, " in the list"});

      // Onto the base time and just around it, then the step from there
      for (int offset = -16; offset <= 16; offset += 16) begin
        apply_landing(base + offset, step_cycle);
        check_settled(step_cycle, $sformatf("landing %0d ns from the base time", offset));
      end
      apply_landing(base, step_cycle);
      repeat (2) @(posedge clk);
      apply_step(delta, step_cycle);
      check_settled(step_cycle, {name, " at the base time"});

      // While a change computes its change time, so the realignment waits for the engine
      base = longint'(time_ns) + 4 * cycle_time + rng.range(0, 3_000);
      write_list(list, base, cycle_time);
      write_register(TAS_REG_CONFIG_CHANGE, 1);
      repeat (rng.range(5, 50)) @(posedge clk);
      apply_step(delta, step_cycle);
      check_settled(step_cycle, {name, " while a change computes"});
      wait_change_done();

      // With the change time known and ahead
      base = longint'(time_ns) + 6 * cycle_time + rng.range(0, 3_000);
      write_list(list, base, cycle_time);
      change_list();
      apply_step(delta, step_cycle);
      check_settled(step_cycle, {name, " with a change time known"});
      wait_change_done();

      // A change written while a realignment computes waits for the engine
      if (direction < 0) begin
        apply_step(-cycle_time, step_cycle);
        base = longint'(time_ns) + 3 * cycle_time;
        write_list(list, base, cycle_time);
        change_list();
        check_settled(step_cycle, "a change during a realignment");
        wait_change_done();
      end

      // A change and a realignment asking in the same step, where the change goes first
      armed_step = delta;
      base = longint'(time_ns) + 5 * cycle_time;
      write_list(list, base, cycle_time);
      change_list();
      step_cycle = u_time.last_step_cycle;
      check_settled(step_cycle, {name, " in the step of the change"});
      wait_change_done();
    end
    figure("steps settled within the bound", $sformatf("%0d", steps_settled));
    figure("engine waits of a change and of a realignment", $sformatf(
           "%0d and %0d", model.change_engine_waits, model.realign_engine_waits));
    require_cover("change waiting for the engine", model.change_engine_waits);
    require_cover("realignment waiting for the engine", model.realign_engine_waits);
    drain(200_000);
    check_counters();
    finish_test();
  endtask

  // A class open across several short entries and the wrap of the list sends frames longer than
  // any one of them, and one that starts before a change and ends in the new list
  task automatic test_across_entries();
    tas_entry_t list[$];
    tas_entry_t next_list[$];
    longint k;
    longint base;
    longint switch_cycle;
    tas_frame probe;
    int length;
    gap_percent = 0;
    list.push_back('{OP_SET_GATE_STATES, 'h08, 1_000});
    list.push_back('{OP_SET_GATE_STATES, 'h09, 800});
    list.push_back('{OP_SET_GATE_STATES, 'h20, 3_000});
    list.push_back('{OP_SET_GATE_STATES, 'h0A, 900});
    list.push_back('{OP_SET_GATE_STATES, 'h08, 700});
    write_list(list, longint'(time_ns) + 10_000, 6_400);
    write_register(TAS_REG_CONTROL, 1);
    change_list();
    wait_change_done();

    // Class 3 is open for 3,400 ns from the start of entry 3 on, through the wrap. A frame offered
    // there with a wire time over the longest entry but inside that time must start at once.
    for (int round = 0; round < 30; round++) begin
      do begin
        @(posedge clk);
        void'(model.steps.last(k));
      end while (!(model.steps[k].valid && model.steps[k].index == 3 && model.busy[EXPRESS] == 0 &&
                   model.steps[k].entry_left > 800));
      length = rng.range(110, 370);
      probe = make_frame(3, length, length);
      repeat (8) @(posedge clk);
      if (!probe.started) begin
        fail($sformatf("class 3 frame %0d (%0d bytes) did not start with %0d ns of open time",
                       probe.seq, length, model.steps[k].open_time[3]));
      end

      // Frames on the classes of a single entry, each short enough for its entry
      length = rng.range(60, 340);
      void'(make_frame(5, length, length));
      length = rng.range(60, 70);
      void'(make_frame(rng.range(0, 1), length, length));
      while (frames_left() != 0) @(posedge clk);
    end
    require_cover("across entries", cover_across_entries);
    require_cover("across the wrap", cover_across_wrap);

    // A new list opens class 3 for 3,000 ns from its change time, which is about 1,400 ns away
    // when it becomes known. A frame of 3,000 ns can start before the switch only across the
    // change. The list between them keeps class 3 open in every entry.
    next_list.push_back('{OP_SET_GATE_STATES, 'h08, 3_000});
    next_list.push_back('{OP_SET_GATE_STATES, 'h00, 3_000});
    list.delete();
    list.push_back('{OP_SET_GATE_STATES, 'h08, 5_000});
    list.push_back('{OP_SET_GATE_STATES, 'h0C, 400});
    for (int round = 0; round < 4; round++) begin
      if (round % 2 == 1) write_list(next_list, longint'(time_ns) + 3_000, 6_000);
      else write_list(list, longint'(time_ns) + 3_000, 5_400);
      write_register(TAS_REG_CONFIG_CHANGE, 1);
      if (round % 2 == 1) begin
        // Starts decided in the next three cycles still follow steps before the write
        repeat (3) @(posedge clk);
        probe = make_frame(3, 351, 351);
        while (model.change_pending) @(posedge clk);
        switch_cycle = cycle;
        while (!probe.started) @(posedge clk);
        if (probe.start_cycle >= switch_cycle) begin
          fail($sformatf("class 3 frame %0d started at cycle %0d, not before the switch at %0d",
                         probe.seq, probe.start_cycle, switch_cycle));
        end
      end
      wait_change_done();
      repeat (rng.range(500, 1_000)) @(posedge clk);
    end
    require_cover("across a change", cover_across_change);
    drain(100_000);
    check_counters();
    finish_test();
  endtask

  // The busy time of a link as the guard band sees it: a frame sized to within a byte or two of
  // the open time left after the busy time of a frame on the other MAC, with one shared link and
  // with two links
  task automatic test_busy_time();
    tas_entry_t list[$];
    longint k;
    longint open;
    longint busy;
    tas_frame first;
    tas_frame second;
    int length;
    int offset;
    bit admitted;
    gap_percent = 0;
    list.push_back('{OP_SET_GATE_STATES, 'h03, 8_000});
    list.push_back('{OP_SET_GATE_STATES, 'h00, 2_000});
    write_register(TAS_REG_FRAME_PREEMPTION, 'h01);
    write_list(list, longint'(time_ns) + 10_000, 10_000);
    write_register(TAS_REG_CONTROL, 1);
    change_list();
    wait_change_done();
    for (int round = 0; round < 48; round++) begin
      bit shared = round < 32;
      write_register(TAS_REG_CONTROL, shared ? 1 : 3);
      do begin
        @(posedge clk);
        void'(model.steps.last(k));
      end while (!(model.steps[k].valid && model.steps[k].index == 0 &&
                   model.steps[k].entry_left inside {[7_000 : 7_500]}));

      // An express frame takes the link, then the preemptable frame is offered so that the
      // block decides it in cycle k + 2 on the step on T(k - 1)
      length = rng.range(100, 400);
      first = make_frame(1, length, length);
      while (!first.started) @(posedge clk);
      repeat (rng.range(0, 20)) @(posedge clk);
      void'(model.steps.last(k));
      open = model.steps[k-1].open_time[0];
      busy = model.busy[PREEMPTABLE] - CYCLE_EIGHTHS;
      busy = (busy > 0) ? (busy + 7) / 8 : 0;
      offset = rng.range(-1, 2);
      length = int'((open - busy) / 8) - WIRE_EXTRA_BYTES + offset;
      second = make_frame(0, length, length);
      repeat (4) @(posedge clk);
      admitted = wire_time_ns(length) + busy <= open;
      if (second.started != admitted) begin
        fail($sformatf(
             "class 0 frame %0d: W(L) %0d ns, busy time %0d ns, open time %0d ns, started %0b",
             second.seq, wire_time_ns(length), busy, open, second.started));
      end
      busy_admitted += admitted;
      busy_refused += !admitted;
      while (frames_left() != 0) @(posedge clk);
    end
    figure("busy time edge admitted and refused", $sformatf(
           "%0d and %0d", busy_admitted, busy_refused));
    require_cover("busy time edge admitted", busy_admitted);
    require_cover("busy time edge refused", busy_refused);
    drain(100_000);
    check_counters();
    finish_test();
  endtask

  // B by the rule in cycle n, in eighths of a nanosecond, from the starts of a burst on an idle link
  function automatic longint rule_busy(tas_frame burst[$], longint n);
    longint busy = 0;
    for (longint k = burst[0].start_cycle; k < n; k++) begin
      busy = (busy > CYCLE_EIGHTHS) ? busy - CYCLE_EIGHTHS : 0;
      foreach (burst[i]) if (burst[i].start_cycle == k) busy += 8 * wire_time_ns(burst[i].stated_length);
    end
    return busy;
  endfunction

  // Cycles until a busy time in eighths has fallen to a limit in whole nanoseconds
  function automatic longint cycles_to_fall(longint busy, longint limit);
    return (busy > 8 * limit) ? (busy - 8 * limit + CYCLE_EIGHTHS - 1) / CYCLE_EIGHTHS : 0;
  endfunction

  // Five one-beat class-7 frames with tuser 4,095 raise B to about 164,600 ns on an express MAC
  // that takes every beat at once. A class-0 frame of 672 ns must then wait until B has fallen to
  // its open time, at most 9,000 ns, less its W(L).
  task automatic test_busy_time_long();
    tas_entry_t list[$];
    tas_frame burst[$];
    tas_frame probe;
    longint last_start;
    longint busy;
    longint earliest;
    longint latest;
    longint window_cycles = (12_000 * 8 + CYCLE_EIGHTHS - 1) / CYCLE_EIGHTHS;
    gap_percent = 0;
    watchdog_limit = cycle + 40_000;
    list.push_back('{OP_SET_GATE_STATES, 'hFF, 2_000});
    list.push_back('{OP_SET_GATE_STATES, 'h80, 3_000});
    list.push_back('{OP_SET_GATE_STATES, 'hFF, 2_000});
    list.push_back('{OP_SET_GATE_STATES, 'hFF, 5_000});
    write_register(TAS_REG_FRAME_PREEMPTION, 0);
    write_list(list, longint'(time_ns) + 10_000, 12_000);
    write_register(TAS_REG_CONTROL, 1);
    change_list();
    wait_change_done();

    for (int i = 0; i < 5; i++) burst.push_back(make_frame(7, 8, 4_095));
    while (!burst[4].started) @(posedge clk);
    last_start = burst[4].start_cycle;
    probe = make_frame(0, 60, 60);

    // The earliest start takes the largest open time of class 0. The latest allows one list cycle
    // for its window to come round once B fits with two cycles of time to spare.
    busy = rule_busy(burst, last_start + 1);
    earliest = last_start + 1 + cycles_to_fall(busy, 9_000 - wire_time_ns(60));
    latest = last_start + 1 + cycles_to_fall(busy, 9_000 - 32 - wire_time_ns(60)) + window_cycles +
        STEP_DELAY + 2;
    $display("class 7 burst: last start in cycle %0d with B %0d ns after it, class 0 due from cycle %0d to %0d",
             last_start, (busy + 7) / 8, earliest, latest);

    while (!probe.started) @(posedge clk);
    busy = rule_busy(burst, probe.start_cycle);
    figure("class 0 start after the burst", $sformatf(
           "cycle %0d, %0d cycles after the last class 7 start, B %0d ns", probe.start_cycle,
           probe.start_cycle - last_start, (busy + 7) / 8));
    if (probe.start_cycle < earliest || probe.start_cycle > latest) begin
      fail($sformatf(
           "class 0 frame started in cycle %0d with B %0d ns by the rule, expected a start from cycle %0d, where B is at most 8,328 ns, to %0d",
           probe.start_cycle, (busy + 7) / 8, earliest, latest));
    end
    drain(100_000);
    check_counters();
    finish_test();
  endtask

  // One event of a class-5 counter in cycle t, and a read set up or a clear completing in cycle
  // t + shift. Gives the value read, after the round for a clear, and the model's value.
  task automatic counter_round(input int counter_offset, input bit clear, input int shift,
                               output int seen, output longint expected);
    int addr = class_register(5, counter_offset);
    int stated = (counter_offset == TAS_REG_LENGTH_MISMATCH) ? 16 : 8;
    longint t;
    longint k;
    longint planned_setup;
    tas_frame f;
    while (u_merge.has_frame(EXPRESS) || u_merge.mid_frame(EXPRESS)) @(posedge clk);
    write_register(addr, 0);
    repeat (4) @(posedge clk);

    // The guard band refuses a frame of 4,000 ns offered with less than that left of its window
    if (counter_offset == TAS_REG_GUARD_BAND_WAITS) begin
      do begin
        @(posedge clk);
        void'(model.steps.last(k));
      end while (!(model.steps[k].gates[5] && model.steps[k].open_time[5] inside {[2_000 : 2_600]}));
      t = cycle + 12;
      f = make_frame(5, 476, 476);
      f.offer_cycle = t;
    end else begin
      t = cycle + 12;
      f = make_frame(5, 8, stated);
      f.offer_cycle = cycle + 2;
      u_merge.stall_until(EXPRESS, t);
    end

    planned_setup = t + shift - (clear ? 2 : 0);
    while (cycle < planned_setup - 1) @(posedge clk);
    if (clear) begin
      write_register(addr, 0);
      if (apb_setup_cycle + 2 != t + shift) begin
        fail($sformatf("testbench: clear completed in cycle %0d, planned %0d cycles from t = %0d",
                       apb_setup_cycle + 2, shift, t));
      end
      while (frames_left() != 0) @(posedge clk);
      repeat (4) @(posedge clk);
      read_register(addr, seen);
    end else begin
      read_register(addr, seen);
      if (read_setup_cycle != t + shift) begin
        fail($sformatf("testbench: read set up in cycle %0d, planned %0d cycles from t = %0d",
                       read_setup_cycle, shift, t));
      end
    end
    expected = read_expected;
    while (frames_left() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    if (model.event_cycle[counter_offset/4][5] != t) begin
      fail($sformatf("testbench: the counter event came in cycle %0d, planned %0d", model.event_cycle[
                     counter_offset/4][5], t));
    end
  endtask

  // Reads set up and clears completing from three cycles before to three cycles after the cycle of
  // a counter event, for every counter of class 5
  task automatic test_counter_timing();
    tas_entry_t list[$];
    int counters[3] = '{TAS_REG_TX_FRAMES, TAS_REG_LENGTH_MISMATCH, TAS_REG_GUARD_BAND_WAITS};
    string names[3] = '{"TX_FRAMES", "LENGTH_MISMATCH", "GUARD_BAND_WAITS"};
    string failures = "";
    gap_percent = 0;
    counter_sweep = 1'b1;
    watchdog_limit = cycle + 100_000;
    write_register(TAS_REG_FRAME_PREEMPTION, 0);
    foreach (counters[i]) begin
      int counter_offset = counters[i];
      string name = names[i];

      // Class 5 is open for 6,000 ns of every 8,000 for the guard band waits
      if (counter_offset == TAS_REG_GUARD_BAND_WAITS) begin
        list.push_back('{OP_SET_GATE_STATES, 'h20, 6_000});
        list.push_back('{OP_SET_GATE_STATES, 'h00, 2_000});
        write_list(list, longint'(time_ns) + 5_000, 8_000);
        write_register(TAS_REG_CONTROL, 1);
        change_list();
        wait_change_done();
      end

      for (int clear = 0; clear < 2; clear++) begin
        string expected_text = "";
        string seen_text = "";
        string what = "read set up in";
        string line;
        if (clear) what = "clear completing in";
        for (int d = -3; d <= 3; d++) begin
          int seen;
          longint model_value;
          int rule = clear ? (d <= 0) : (d >= 1);
          counter_round(counter_offset, clear, d, seen, model_value);
          if (model_value != rule) begin
            fail($sformatf("%s[5] %s at %0d cycles from t: the model gives %0d, the rule %0d", name,
                           what, d, model_value, rule));
          end
          expected_text = {expected_text, (d == -3) ? "" : ", ", $sformatf("%0d", rule)};
          seen_text = {seen_text, (d == -3) ? "" : ", ", $sformatf("%0d", seen)};
        end
        line = $sformatf("%s[5] %s t-3 to t+3: expected %s, seen %s", name, what, expected_text,
                         seen_text);
        $display("%s", line);
        if (expected_text != seen_text) failures = {failures, (failures == "") ? "" : "; ", line};
      end
    end
    if (failures != "") fail(failures);
    counter_sweep = 1'b0;
    drain(100_000);
    check_counters();
    finish_test();
  endtask

  // Frames whose stated length differs from their beats
  task automatic test_length_mismatch();
    tas_entry_t list[$];
    longint cycle_time;
    gap_percent = 20;
    random_list(list, cycle_time, 0);
    write_list(list, longint'(time_ns) + 10_000, cycle_time);
    write_register(TAS_REG_CONTROL, 1);
    change_list();
    wait_change_done();
    add_frames(300, 25);
    repeat (60_000) @(posedge clk);
    drain(200_000);
    require_cover("length mismatch", cover_length_mismatch);
    check_counters();
    finish_test();
  endtask

  // Reset under traffic, then a beat and an APB access in the first cycle after reset
  task automatic test_reset_traffic();
    tas_entry_t list[$];
    longint cycle_time;
    gap_percent = 20;
    for (int round = 0; round < 3; round++) begin
      random_list(list, cycle_time, 20);
      write_register(TAS_REG_FRAME_PREEMPTION, rng.range(0, 255));
      write_list(list, longint'(time_ns) + 10_000, cycle_time);
      write_register(TAS_REG_CONTROL, 3);
      change_list();
      add_frames(200, 5);
      repeat (rng.range(15_000, 30_000)) @(posedge clk);

      // Reset, then an access in the setup phase of the first cycle after it
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      repeat (3) @(posedge clk);
      cover_first_cycle_apb++;
      expect_read(TAS_REG_CONTROL, 0, "CONTROL after reset");
      expect_read(TAS_REG_STATUS, 0, "STATUS after reset");
    end
    require_cover("first-cycle beat", cover_first_cycle_beat);
    drain(300_000);
    check_counters();
    finish_test();
  endtask

  // Open time of class 3 1,500 ns into entry 2, with entries of 2,000, 3,000, 2,000 and 5,000 ns
  // and class 3 closed only in entry 1: 7,500 ns through the wrap
  function automatic void check_open_time_example();
    tas_entry_t list[] = new[4];
    mlw_tas_list_times times;
    longint open;
    list[0] = '{OP_SET_GATE_STATES, 'h08, 2_000};
    list[1] = '{OP_SET_GATE_STATES, 'h00, 3_000};
    list[2] = '{OP_SET_GATE_STATES, 'h08, 2_000};
    list[3] = '{OP_SET_GATE_STATES, 'h08, 5_000};
    times = new(list, 4, 12_000, NUM_CLASSES);
    open = 500 + times.open_after[TAS_MAX_CLASSES*2+3];
    if (open != 7_500) fail($sformatf("the model gives %0d ns for the open time example", open));
  endfunction

  // Register map, reset values and errors
  task automatic test_registers();
    int data;
    expect_read(TAS_REG_CONTROL, 0, "CONTROL");
    expect_read(TAS_REG_FRAME_PREEMPTION, 0, "FRAME_PREEMPTION");
    expect_read(TAS_REG_CONFIG_CHANGE, 0, "CONFIG_CHANGE");
    expect_read(TAS_REG_STATUS, 0, "STATUS");
    write_register(TAS_REG_FRAME_PREEMPTION, 'h1A5);
    expect_read(TAS_REG_FRAME_PREEMPTION, 'hA5 & ((1 << NUM_CLASSES) - 1), "FRAME_PREEMPTION");
    write_register(TAS_REG_HOLD_ADVANCE, 1234);
    expect_read(TAS_REG_HOLD_ADVANCE, 1234, "HOLD_ADVANCE");
    write_register(TAS_REG_RELEASE_ADVANCE, 567);
    expect_read(TAS_REG_RELEASE_ADVANCE, 567, "RELEASE_ADVANCE");
    write_register(TAS_REG_ADMIN_BASE_TIME, 'h1234_5678);
    write_register(TAS_REG_ADMIN_BASE_TIME + 4, 'h9ABC);
    expect_read(TAS_REG_ADMIN_BASE_TIME, 'h1234_5678, "ADMIN_BASE_TIME low");
    expect_read(TAS_REG_ADMIN_BASE_TIME + 4, 'h9ABC, "ADMIN_BASE_TIME high");
    write_register(TAS_REG_ADMIN_CYCLE_TIME, 100_000);
    expect_read(TAS_REG_ADMIN_CYCLE_TIME, 100_000, "ADMIN_CYCLE_TIME");
    write_register(TAS_REG_ADMIN_LIST_LENGTH, 'h10A);
    expect_read(TAS_REG_ADMIN_LIST_LENGTH, model.admin_length, "ADMIN_LIST_LENGTH");
    for (int i = 0; i < LIST_DEPTH; i += LIST_DEPTH / 4 + 1) begin
      write_register(TAS_REG_ADMIN_LIST + 8 * i, 'h100 | i);
      write_register(TAS_REG_ADMIN_LIST + 8 * i + 4, 1000 + i);
      expect_read(TAS_REG_ADMIN_LIST + 8 * i, 'h100 | i, "admin entry");
      expect_read(TAS_REG_ADMIN_LIST + 8 * i + 4, 1000 + i, "admin interval");
    end
    expect_error(1'b1, TAS_REG_ID, "ID");
    expect_error(1'b1, TAS_REG_STATUS, "STATUS");
    expect_error(1'b1, TAS_REG_OPER_LIST, "oper entry 0");
    expect_error(1'b0, TAS_REG_ADMIN_LIST + 8 * LIST_DEPTH, "admin entry past the list");
    expect_error(1'b0, class_register(NUM_CLASSES, 0), "counter past the classes");
    read_register(TAS_REG_ID, data);
    if (data != TAS_ID_VALUE) fail($sformatf("ID reads %08h", data));
    expect_read(TAS_REG_BUILD, (LIST_DEPTH << 8) | NUM_CLASSES, "BUILD");
    check_counters();
    finish_test();
  endtask

  // TEST SELECTION
  initial begin
    string list_name;
    rst_n = 1'b1;
    armed = 1'b0;
    epoch = 0;
    gap_percent = 0;
    armed_step = 0;
    steps_settled = 0;
    busy_admitted = 0;
    busy_refused = 0;
    counter_sweep = 1'b0;
    watchdog_limit = 3_000_000;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "none";
    if (!$value$plusargs("NAME=%s", list_name)) list_name = test;
    test_name = {BUILD_NAME, "_", list_name};
    rng = new(longint'(seed) + 17);
    setup = new(1);
    setup.max_ingress_stall = 1_000_000_000;
    model = new(NUM_CLASSES, LIST_DEPTH);
    check_open_time_example();
    start_time = 64'd1_000_000_000 + longint'(rng.next32());
    for (int c = 0; c < NUM_CLASSES; c++) begin
      next_seq[c] = 0;
      offered[c] = null;
      source_gap[c] = 0;
    end
    $display("%s: seed %0d", test_name, seed);

    #1;
    rst_n = 1'b0;
    @(posedge clk);
    armed <= 1'b1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Each test runs in a fork of its own, which Verilator compiles as a separate coroutine. One
    // coroutine holding every test took most of the build time of this folder.
    case (test)
      "random_lists": fork test_random_lists(4, 0, 1'b0); join
      "random_preemption": fork test_random_lists(4, 20, 1'b1); join
      "list_change": fork test_list_change(); join
      "hold_release": fork test_hold_release(); join
      "time_steps": fork test_time_steps(); join
      "double_step_back": fork test_double_step_back(); join
      "guard_band_edge": fork test_guard_band_edge(); join
      "length_mismatch": fork test_length_mismatch(); join
      "guard_band_exemption": fork test_guard_band_exemption(); join
      "entry_over": fork test_entry_over(); join
      "fragment_hold": fork test_fragment_hold(); join
      "step_sizes": fork test_step_sizes(); join
      "across_entries": fork test_across_entries(); join
      "busy_time": fork test_busy_time(); join
      "busy_time_long": fork test_busy_time_long(); join
      "counter_timing": fork test_counter_timing(); join
      "reset_traffic": fork test_reset_traffic(); join
      "registers": fork test_registers(); join
      default: fail($sformatf("no test named %s", test));
    endcase
  end

endmodule
