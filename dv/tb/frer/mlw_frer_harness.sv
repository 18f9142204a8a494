module mlw_frer_harness
  import mlw_tb_pkg::*;
  import mlw_frer_model_pkg::*;
  import mlw_frer_tb_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned NUM_STREAMS = 32,
  parameter int unsigned USER_W = 19,
  parameter string BUILD_NAME = "v16",
  localparam int unsigned STREAM_W = $clog2(NUM_STREAMS),
  localparam int unsigned TUSER_W = USER_W + 1 + STREAM_W
) (
  output logic clk,
  output logic rst_n,

  // INPUT STREAMS
  output logic [NUM_PORTS-1:0] s_axis_tvalid,
  input logic [NUM_PORTS-1:0] s_axis_tready,
  output logic [NUM_PORTS-1:0][63:0] s_axis_tdata,
  output logic [NUM_PORTS-1:0][7:0] s_axis_tkeep,
  output logic [NUM_PORTS-1:0] s_axis_tlast,
  output logic [NUM_PORTS-1:0][TUSER_W-1:0] s_axis_tuser,

  // OUTPUT STREAMS
  input logic [NUM_PORTS-1:0] m_axis_tvalid,
  output logic [NUM_PORTS-1:0] m_axis_tready,
  input logic [NUM_PORTS-1:0][63:0] m_axis_tdata,
  input logic [NUM_PORTS-1:0][7:0] m_axis_tkeep,
  input logic [NUM_PORTS-1:0] m_axis_tlast,
  input logic [NUM_PORTS-1:0][TUSER_W-1:0] m_axis_tuser,

  // APB
  output logic psel,
  output logic penable,
  output logic pwrite,
  output logic [15:0] paddr,
  output logic [31:0] pwdata,
  input logic [31:0] prdata,
  input logic pready,
  input logic pslverr
);

  localparam realtime CLOCK_PERIOD = 15.625ns;  // 64 MHz
  localparam int RESET_EDGES = 3;
  localparam int TAIL_MARGIN = 2;  // cycles from an input tlast until the output may not stall
  localparam int START_MARGIN = 2;  // cycles from a decision until the first beat is valid

  typedef struct {
    longint key;
    mlw_frer_frame frame;
  } mlw_slot_t;

  bit active;
  longint cycle;
  longint since_reset;
  logic in_reset;
  logic armed;
  logic [NUM_PORTS-1:0] source_idle;
  int source_peak[NUM_PORTS];
  int sink_peak[NUM_PORTS];
  int stall_peak[NUM_PORTS];
  int unused_stall[NUM_PORTS];
  longint watchdog_limit;
  mlw_frer_model model;
  mlw_random rng;
  int seed;
  string test;

  // CLOCK AND RESET STATE
  initial begin
    clk = 1'b0;
    active = $test$plusargs({"BUILD=", BUILD_NAME});
    if (active) forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // The block counts as in reset until the third rising edge after rst_n rises.
  assign in_reset = !rst_n || since_reset < RESET_EDGES;

  // PORTS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    mlw_frer_source #(
      .TUSER_W(TUSER_W)
    ) u_source (
      .clk(clk),
      .port(p),
      .rst_n(rst_n),
      .cycle(cycle),
      .idle(source_idle[p]),
      .peak_fill(source_peak[p]),
      .tvalid(s_axis_tvalid[p]),
      .tready(s_axis_tready[p]),
      .tdata(s_axis_tdata[p]),
      .tkeep(s_axis_tkeep[p]),
      .tlast(s_axis_tlast[p]),
      .tuser(s_axis_tuser[p])
    );

    mlw_axis_checker #(
      .USER_W(TUSER_W),
      .BLOCK_IS_MASTER(1'b0)
    ) u_input_checker (
      .clk(clk),
      .port(p),
      .rst_n(rst_n),
      .in_reset(in_reset),
      .armed(armed),
      .cycle(cycle),
      .tvalid(s_axis_tvalid[p]),
      .tready(s_axis_tready[p]),
      .tdata(s_axis_tdata[p]),
      .tkeep(s_axis_tkeep[p]),
      .tlast(s_axis_tlast[p]),
      .tuser(s_axis_tuser[p]),
      .peak_stall(stall_peak[p])
    );

    mlw_egress_mac u_sink (
      .clk(clk),
      .port(p),
      .rst_n(rst_n),
      .cycle(cycle),
      .tvalid(m_axis_tvalid[p]),
      .tready(m_axis_tready[p]),
      .tkeep(m_axis_tkeep[p]),
      .tlast(m_axis_tlast[p]),
      .peak_fill(sink_peak[p])
    );

    mlw_axis_checker #(
      .USER_W(TUSER_W),
      .BLOCK_IS_MASTER(1'b1)
    ) u_output_checker (
      .clk(clk),
      .port(p),
      .rst_n(rst_n),
      .in_reset(in_reset),
      .armed(armed),
      .cycle(cycle),
      .tvalid(m_axis_tvalid[p]),
      .tready(m_axis_tready[p]),
      .tdata(m_axis_tdata[p]),
      .tkeep(m_axis_tkeep[p]),
      .tlast(m_axis_tlast[p]),
      .tuser(m_axis_tuser[p]),
      .peak_stall(unused_stall[p])
    );
  end

  // APB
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

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > watchdog_limit) fail($sformatf("watchdog expired at cycle %0d", cycle));
  end

  // SCOREBOARD STATE
  mlw_frer_frame arriving[NUM_PORTS];
  int input_beats[NUM_PORTS];
  int input_index[NUM_PORTS];
  mlw_frer_frame_list undecided[NUM_PORTS];
  mlw_frer_frame_list leaving[NUM_PORTS];
  byte unsigned output_bytes[NUM_PORTS][$];
  longint unsigned output_user[NUM_PORTS];
  int output_beats[NUM_PORTS];
  longint output_done[NUM_PORTS];  // cycle of the port's last output tlast
  bit strip_gap_seen[NUM_PORTS];
  longint taken_slot;  // decision slot taken by a counter read
  longint lost_slot[NUM_PORTS];  // last slot a read took while the port had a frame ready
  bit discard_ahead[NUM_PORTS];  // the port's last decided frame was discarded
  bit check_start;  // check the start of frames decided after their input tlast
  bit apb_sampled;
  int apb_expected;
  bit apb_expected_error;

  // Figures and cover counts
  int frames_in;
  int frames_out;
  longint bytes_out;
  int frames_discarded;
  int frames_cut;
  int reads_checked;
  int writes_checked;
  int epoch;
  int first_cycle_beats;
  int first_cycle_transfers;
  int stalls_inside_frame;
  int late_starts;
  string first_cycle_idle;  // reset number and port of each source with no beat in cycle 0

  function automatic void clear_scoreboard();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (undecided[p] == null) undecided[p] = new();
      if (leaving[p] == null) leaving[p] = new();
      frames_cut += undecided[p].items.size() + leaving[p].items.size();
      if (arriving[p] != null || output_beats[p] != 0) frames_cut++;
      if (model != null && (arriving[p] != null || output_beats[p] != 0)) model.hit("reset_cuts_frame");
      arriving[p] = null;
      input_beats[p] = 0;
      input_index[p] = 0;
      undecided[p].items.delete();
      leaving[p].items.delete();
      output_bytes[p].delete();
      output_beats[p] = 0;
      output_done[p] = -1;
      lost_slot[p] = -1;
      discard_ahead[p] = 1'b0;
      strip_gap_seen[p] = 1'b0;
    end
    apb_sampled = 1'b0;
    taken_slot = -1;
  endfunction

  // INPUT SIDE
  function automatic void take_input(int p, longint c);
    mlw_frer_frame f = arriving[p];
    if (f == null) begin
      f = new();
      f.port = p;
      f.index = input_index[p]++;
      f.user = longint'(s_axis_tuser[p]);
      f.stream = int'(s_axis_tuser[p][STREAM_W-1:0]);
      f.stream_valid = s_axis_tuser[p][STREAM_W];
      f.trigger_cycle = -1;
      f.last_cycle = -1;
      input_beats[p] = 0;
      arriving[p] = f;
      if (c == 0) begin
        first_cycle_beats++;
        model.hit("first_cycle_beat");
      end
    end
    for (int i = 0; i < 8; i++) if (s_axis_tkeep[p][i]) f.data.push_back(s_axis_tdata[p][8*i+:8]);

    // Byte 17 is in beat 2
    if (f.trigger_cycle < 0 && (input_beats[p] == 2 || s_axis_tlast[p])) begin
      f.trigger_cycle  = c;
      f.decision_cycle = model.decision_slot(p, c);
      undecided[p].items.push_back(f);
    end
    input_beats[p]++;
    if (s_axis_tlast[p]) begin
      f.last_cycle = c;
      arriving[p] = null;
      frames_in++;
    end
  endfunction

  // A counter read takes the slot after its setup cycle, and the owner's frames move to later slots
  function automatic void give_slot_to_read(longint c);
    int p = int'(c % NUM_PORTS);
    longint previous = c;
    if (c != taken_slot) return;
    model.hit("read_takes_slot");
    if (undecided[p].items.size() == 0 || undecided[p].items[0].decision_cycle != c) return;
    model.hit("read_delays_decision");
    lost_slot[p] = c;
    foreach (undecided[p].items[i]) begin
      undecided[p].items[i].decision_cycle = model.next_slot(p, undecided[p].items[i].trigger_cycle, previous);
      previous = undecided[p].items[i].decision_cycle;
    end
    model.last_decision[p] = previous;
  endfunction

  function automatic bit slot_is_due(longint d);
    int p = int'(d % NUM_PORTS);
    return undecided[p].items.size() != 0 && undecided[p].items[0].decision_cycle == d;
  endfunction

  function automatic void make_decisions(longint c);
    give_slot_to_read(c);
    for (int p = 0; p < NUM_PORTS; p++) begin
      mlw_frer_frame f;
      if (undecided[p].items.size() == 0) continue;
      f = undecided[p].items[0];
      if (f.decision_cycle < c) begin
        fail($sformatf("testbench: %s missed its decision cycle %0d", f.name(), f.decision_cycle));
      end
      if (f.decision_cycle != c) continue;
      void'(undecided[p].items.pop_front());
      model.decide(f);
      if (f.passes()) begin
        f.after_discard = discard_ahead[p];
        discard_ahead[p] = 1'b0;
        leaving[p].items.push_back(f);
      end else begin
        discard_ahead[p] = 1'b1;
        frames_discarded++;
      end
    end
  endfunction

  // OUTPUT SIDE
  function automatic void check_output(int p, longint c);
    mlw_frer_frame f;
    mlw_bytes_t expected;
    if (leaving[p].items.size() == 0) begin
      fail($sformatf(
           "output %0d cycle %0d: a frame of %0d bytes (%s...) left that the model discards or has not decided",
           p,
           c,
           output_bytes[p].size(),
           bytes_text(
               output_bytes[p], 0, 24
           )
           ));
    end
    f = leaving[p].items.pop_front();
    if (f.last_cycle < 0) begin
      fail($sformatf("output %0d cycle %0d: %s left before its input tlast", p, c, f.name()));
    end
    expected = edited_bytes(f);
    if (output_user[p] != f.user) begin
      fail($sformatf(
           "output %0d cycle %0d: %s left with tuser %0h, expected %0h",
           p,
           c,
           f.name(),
           output_user[p],
           f.user
           ));
    end
    if (output_bytes[p].size() != expected.size()) begin
      fail($sformatf(
           "output %0d cycle %0d: %s (%s, sequence_number %0d) left with %0d bytes, expected %0d",
           p,
           c,
           f.name(),
           f.outcome.name(),
           f.sequence_number,
           output_bytes[p].size(),
           expected.size()
           ));
    end
    foreach (expected[i]) begin
      if (output_bytes[p][i] != expected[i]) begin
        fail($sformatf(
             "output %0d cycle %0d: %s (%s, sequence_number %0d) byte %0d is %02h, expected %02h (bytes 8 to 23 seen %s, expected %s)",
             p,
             c,
             f.name(),
             f.outcome.name(),
             f.sequence_number,
             i,
             output_bytes[p][i],
             expected[i],
             bytes_text(
                 output_bytes[p], 8, 16
             ),
             bytes_text(
                 expected, 8, 16
             )
             ));
      end
    end
    if (f.data.size() > 2048) model.hit("jumbo");
    case (f.outcome)
      OUTCOME_GENERATED: model.hit((f.data.size() % 8 inside {1, 2}) ? "insert_same_beats" : "insert_extra_beat");
      OUTCOME_STRIPPED: model.hit((f.data.size() % 8 inside {1, 2, 3, 4, 5, 6}) ? "strip_fewer_beats" : "strip_same_beats");
      default: ;
    endcase
    frames_out++;
    bytes_out += expected.size();
  endfunction

  function automatic void take_output(int p, longint c);
    if (output_beats[p] == 0) output_user[p] = longint'(m_axis_tuser[p]);
    else if (longint'(m_axis_tuser[p]) != output_user[p]) begin
      fail($sformatf(
           "output %0d cycle %0d: tuser changed from %0h to %0h inside a frame",
           p,
           c,
           output_user[p],
           m_axis_tuser[p]
           ));
    end
    for (int i = 0; i < 8; i++) if (m_axis_tkeep[p][i]) output_bytes[p].push_back(m_axis_tdata[p][8*i+:8]);
    output_beats[p]++;
    if (m_axis_tlast[p]) begin
      check_output(p, c);
      output_bytes[p].delete();
      output_beats[p] = 0;
      output_done[p] = c;
      strip_gap_seen[p] = 1'b0;
    end
  endfunction

  // A started frame keeps tvalid high to its tlast once its input has all come in, but for one
  // cycle after the first beat of a stripped frame. Where a test asks for it, a frame decided in d
  // has its first beat valid in d + 2 when the frames ahead of it have left by d. A discarded frame
  // leaves unseen, so a frame just behind one is not checked.
  function automatic void check_output_stall(int p, longint c);
    mlw_frer_frame f;
    longint ready_cycle;
    if (m_axis_tvalid[p] || leaving[p].items.size() == 0) return;
    f = leaving[p].items[0];
    if (output_beats[p] == 0) begin
      if (!check_start || f.after_discard || output_done[p] > f.decision_cycle) return;
      ready_cycle = f.decision_cycle;
      if (c >= ready_cycle + START_MARGIN) begin
        late_starts++;
        fail($sformatf("output %0d cycle %0d: %s, decided in cycle %0d with input tlast in %0d, has not started",
                       p, c, f.name(), f.decision_cycle, f.last_cycle));
      end
      return;
    end
    if (f.outcome == OUTCOME_STRIPPED && !strip_gap_seen[p]) begin
      strip_gap_seen[p] = 1'b1;
      return;
    end
    if (f.last_cycle >= 0 && c > f.last_cycle + TAIL_MARGIN) begin
      stalls_inside_frame++;
      fail($sformatf(
           "output %0d cycle %0d: tvalid low inside %s, whose input tlast came in cycle %0d",
           p,
           c,
           f.name(),
           f.last_cycle
           ));
    end
  endfunction

  // APB SIDE
  function automatic void check_transfer(longint c);
    bit error;
    if (pwrite) begin
      if (model.is_counter(paddr) || model.is_control(paddr)) return;
      error = model.write(int'(paddr), int'(pwdata), c);
      if (pslverr != error) begin
        fail($sformatf(
             "APB write of %s (%04h) in cycle %0d: PSLVERR %0b, expected %0b",
             model.register_name(
                 int'(paddr)
             ),
             paddr,
             c,
             pslverr,
             error
             ));
      end
      writes_checked++;
      return;
    end
    if (pslverr != apb_expected_error || prdata != apb_expected) begin
      fail($sformatf(
           "APB read of %s (%04h) in cycle %0d: %08h with PSLVERR %0b, expected %08h with %0b",
           model.register_name(
               int'(paddr)
           ),
           paddr,
           c,
           prdata,
           pslverr,
           apb_expected,
           apb_expected_error
           ));
    end
    reads_checked++;
  endfunction

  function automatic void write_early(longint c, bit control);
    bit error = model.write(int'(paddr), int'(pwdata), c);
    if (pslverr != error) begin
      fail($sformatf(
           "APB write of %s (%04h) in cycle %0d: PSLVERR %0b, expected %0b",
           model.register_name(
               int'(paddr)
           ),
           paddr,
           c,
           pslverr,
           error
           ));
    end
    writes_checked++;
  endfunction

  // ONE CYCLE
  // The model takes each cycle's events in the order that the specification gives them.
  function automatic void observe();
    longint c;
    bit completing;
    bit counter_write;
    bit control_write;
    if (since_reset < RESET_EDGES) return;
    c = since_reset - RESET_EDGES;
    completing = psel && penable && pready;
    counter_write = completing && pwrite && model.is_counter(paddr);
    control_write = completing && pwrite && model.is_control(paddr);

    // Registers as they stand in the first access cycle
    if (psel && penable && !apb_sampled) begin
      apb_expected = model.read(int'(paddr), apb_expected_error);
      apb_sampled  = 1'b1;
      if (c == 1) begin
        first_cycle_transfers++;
        model.hit("first_cycle_transfer");
      end
    end

    // Counter clears keep the events counted at their own edge
    if (counter_write) write_early(c, 1'b0);
    model.commit(c);

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (m_axis_tvalid[p] && !m_axis_tready[p]) model.hit("output_backpressure");
      if (s_axis_tvalid[p] && !s_axis_tready[p]) model.hit("input_stall");
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (c == 0 && !s_axis_tvalid[p]) first_cycle_idle = {first_cycle_idle, $sformatf(" %0d:%0d", epoch, p)};
    end
    if (c == 0 && s_axis_tready != '1) begin
      fail($sformatf("s_axis_tready is %0h in the first cycle after reset", s_axis_tready));
    end
    for (int p = 0; p < NUM_PORTS; p++) if (s_axis_tvalid[p] && s_axis_tready[p]) take_input(p, c);

    if (control_write && model.streams[model.stream_of(int'(paddr))].restarts(int'(pwdata))) begin
      model.control_written[model.stream_of(int'(paddr))] = 1'b1;
    end
    if (completing && pwrite && (paddr & 16'h003C) == 16'(REG_GEN_SEQ) && paddr >= 16'(REG_STREAM_BASE)) begin
      model.sequence_written[model.stream_of(int'(paddr))] = 1'b1;
    end
    make_decisions(c);
    if (psel && !penable && !pwrite) begin
      // A port with a frame ready never loses two slots in a row, so the read then takes the
      // slot after it
      if (model.takes_slot(int'(paddr))) begin
        taken_slot = c + 1;
        if (slot_is_due(c + 1) && lost_slot[int'((c + 1) % NUM_PORTS)] == c + 1 - NUM_PORTS) begin
          taken_slot = c + 2;
          model.hit("read_skips_slot");
        end
      end
      else if (slot_is_due(c + 1)) model.hit("read_leaves_slot");
    end
    model.tick(c);
    if (control_write) write_early(c, 1'b1);
    model.control_written.delete();
    model.sequence_written.delete();
    if (completing) begin
      check_transfer(c);
      apb_sampled = 1'b0;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (m_axis_tvalid[p] && m_axis_tready[p]) take_output(p, c);
      else check_output_stall(p, c);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
      if (since_reset != 0) epoch++;
      if (model != null) begin
        model.reset_all();
        clear_scoreboard();
      end
    end else begin
      if (model != null) observe();
      since_reset <= since_reset + 1;
    end
  end

  // REGISTER ACCESS
  function automatic int stream_address(int s, int offset);
    return REG_STREAM_BASE + REG_STREAM_STRIDE * s + offset;
  endfunction

  function automatic int control_word(mlw_frer_function_e function_code, bit match, int history,
                                      int timeout, bit take_tagless = 1'b0);
    return int'(function_code) | (int'(match) << 2) | (int'(take_tagless) << 3) |
        ((history & 'h3F) << 8) | (timeout << 16);
  endfunction

  task automatic apb_read(input int addr, output int data);
    bit error;
    u_apb.transfer(1'b0, addr, 0, data, error);
  endtask

  task automatic apb_write(input int addr, input int data);
    bit error;
    int unused;
    u_apb.transfer(1'b1, addr, data, unused, error);
  endtask

  task automatic configure(int s, mlw_frer_function_e function_code, bit match, int history,
                           int timeout = 0, bit take_tagless = 1'b0);
    apb_write(stream_address(s, REG_STREAM_CONTROL), control_word(
              function_code, match, history, timeout, take_tagless));
  endtask

  // Every register of every stream, each read checked against the model
  task automatic read_all_registers();
    int value;
    apb_read(REG_ID, value);
    apb_read(REG_BUILD, value);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int offset = 0; offset <= REG_COUNTER_BASE + 4 * (NUM_COUNTERS - 1); offset += 4) begin
        apb_read(stream_address(s, offset), value);
      end
    end
  endtask

  // TRAFFIC
  function automatic mlw_frer_frame make_frame(int s, bit stream_valid, mlw_bytes_t data);
    mlw_frer_frame f = new();
    longint unsigned user_bits = {rng.next32(), rng.next32()};
    f.data = data;
    f.stream = s;
    f.stream_valid = stream_valid;
    if (USER_W < 64) user_bits &= (64'd1 << USER_W) - 1;
    f.user = (user_bits << (STREAM_W + 1)) | (longint'(stream_valid) << STREAM_W) | longint'(s);
    return f;
  endfunction

  function automatic int pick_length(int low, int high);
    // Mostly short frames, so the decisions come thick, with some long ones
    if (rng.chance(15)) return rng.range(low, (high > 1518) ? 1518 : high);
    return rng.range(low, (high < low + 120) ? high : low + 120);
  endfunction

  class mlw_plan;
    mlw_slot_t slots[NUM_PORTS][$];
  endclass

  function automatic void add_slot(mlw_plan plan, int p, longint key, mlw_frer_frame f);
    mlw_slot_t slot;
    slot.key = key;
    slot.frame = f;
    plan.slots[p].push_back(slot);
  endfunction

  // Each port sends its frames in key order
  function automatic void submit(mlw_plan plan);
    for (int p = 0; p < NUM_PORTS; p++) begin
      plan.slots[p].sort with (item.key);
      foreach (plan.slots[p][i]) sources.pending[p].items.push_back(plan.slots[p][i].frame);
      plan.slots[p].delete();
    end
  endfunction

  // The talker's frames of one stream, copied onto member ports with loss, duplicates and
  // reordering. The key spacing of 64 per number lets a jitter of j move a copy by about j numbers.
  typedef struct {
    int loss_percent;
    int duplicate_percent;
    int jitter_percent;
    int jitter_span;
    int far_percent;
    int far_span;
    int tagless_percent;
    int min_length;
    int max_length;
    int jumbo_percent;
    int vlan_percent;
  } mlw_copy_rules_t;

  function automatic mlw_copy_rules_t default_rules();
    mlw_copy_rules_t rules;
    rules.loss_percent = 10;
    rules.duplicate_percent = 5;
    rules.jitter_percent = 20;
    rules.jitter_span = 6;
    rules.far_percent = 0;
    rules.far_span = 0;
    rules.tagless_percent = 0;
    rules.min_length = 18;
    rules.max_length = 400;
    rules.jumbo_percent = 0;
    rules.vlan_percent = 20;
    return rules;
  endfunction

  function automatic void add_redundant(mlw_plan plan, int s, int members[$], int first_sequence,
                                        int count, longint start_key, mlw_copy_rules_t rules);
    for (int k = 0; k < count; k++) begin
      int sequence_number = (first_sequence + k) & 'hFFFF;
      int length = pick_length(rules.min_length, rules.max_length);
      bit with_tag = !rng.chance(rules.tagless_percent);
      mlw_frer_frame f;
      mlw_bytes_t data;
      bit vlan = rng.chance(rules.vlan_percent);
      int offset = vlan ? TAG_OFFSET + VLAN_BYTES : TAG_OFFSET;
      if (!with_tag && rng.chance(30)) length = rng.range(1, offset + TAG_BYTES - 1);
      if (rules.jumbo_percent != 0 && rng.chance(rules.jumbo_percent)) length = rng.range(9000, 9216);
      if (with_tag && length < offset + TAG_BYTES) length = offset + TAG_BYTES;
      data = make_bytes(s, sequence_number, length, 1'b1, 0, vlan);

      // Tagless forms: too short, another EtherType, or only its first byte right
      if (!with_tag && length < offset + TAG_BYTES && length >= offset + 2 && rng.chance(50)) begin
        data[offset] = TAG_TYPE_HIGH;
        data[offset+1] = TAG_TYPE_LOW;
      end
      if (!with_tag && length >= offset + TAG_BYTES) begin
        data[offset] = rng.chance(50) ? TAG_TYPE_HIGH : 8'h08;
        data[offset+1] = rng.chance(50) ? 8'h00 : TAG_TYPE_HIGH;
      end
      f = make_frame(s, 1'b1, data);
      foreach (members[m]) begin
        int copies = rng.chance(rules.duplicate_percent) ? 2 : 1;
        if (rng.chance(rules.loss_percent)) continue;
        for (int copy = 0; copy < copies; copy++) begin
          longint key = start_key + 64 * longint'(k) + longint'(rng.range(0, 63));
          if (rng.chance(rules.jitter_percent)) key += 64 * rng.range(-rules.jitter_span, rules.jitter_span);
          if (rules.far_percent != 0 && rng.chance(rules.far_percent)) key += 64 * rules.far_span;
          if (copy != 0) key += 64 * rng.range(0, 3);
          add_slot(plan, members[m], key, f);
        end
      end
    end
  endfunction

  // Frames of a generate, pass or unmarked stream on one port
  function automatic void add_single(mlw_plan plan, int s, bit stream_valid, int p, int count,
                                     longint start_key, int min_length, int max_length,
                                     int tagged_percent = 0);
    for (int k = 0; k < count; k++) begin
      int length = pick_length(min_length, max_length);
      mlw_frer_frame f = make_frame(s, stream_valid, make_bytes(
                                    s, k + 1000 * p, length, rng.chance(tagged_percent), 77, rng.chance(20)));
      add_slot(plan, p, start_key + 64 * longint'(k) + longint'(rng.range(0, 63)), f);
    end
  endfunction

  // COMMON STEPS
  task automatic release_reset();
    @(posedge clk);
    #(CLOCK_PERIOD * 0.4);
    rst_n = 1'b1;
    while (since_reset < RESET_EDGES) @(posedge clk);
  endtask

  task automatic drain(int limit = 400_000);
    longint start = cycle;
    int quiet = 0;
    while (quiet < 64) begin
      bit busy = !sources.empty() || source_idle != '1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (arriving[p] != null || undecided[p].items.size() != 0 ||
            leaving[p].items.size() != 0 || output_beats[p] != 0)
          busy = 1'b1;
      end
      quiet = busy ? 0 : quiet + 1;
      if (cycle - start > limit) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (leaving[p].items.size() != 0) begin
            fail($sformatf(
                 "drain: %0d frames never left output %0d, the first %s (%s)",
                 leaving[p].items.size(),
                 p,
                 leaving[p].items[0].name(),
                 leaving[p].items[0].outcome.name()
                 ));
          end
        end
        fail($sformatf("drain: the block did not empty within %0d cycles", limit));
      end
      @(posedge clk);
    end
  endtask

  task automatic finish_test(string required[$] = {});
    string missing = "";
    drain();
    read_all_registers();
    report();
    foreach (required[i]) if (model.hits(required[i]) == 0) missing = {missing, " ", required[i]};
    if (missing != "") fail($sformatf("cover points not hit:%s", missing));
    $display("RESULT %s PASS", test_name);
    $finish;
  endtask

  task automatic report();
    int peak_stall = 0;
    int peak_fill = 0;
    foreach (stall_peak[p]) if (stall_peak[p] > peak_stall) peak_stall = stall_peak[p];
    foreach (source_peak[p]) if (source_peak[p] > peak_fill) peak_fill = source_peak[p];
    figure("frames in, out, discarded, cut by reset", $sformatf(
           "%0d, %0d, %0d, %0d", frames_in, frames_out, frames_discarded, frames_cut));
    figure("decision outcomes", $sformatf(
           "unchanged %0d, generated %0d, recovered %0d, stripped %0d, tagless %0d, duplicate %0d, rogue %0d",
           model.outcomes[OUTCOME_UNCHANGED],
           model.outcomes[OUTCOME_GENERATED],
           model.outcomes[OUTCOME_RECOVERED],
           model.outcomes[OUTCOME_STRIPPED],
           model.outcomes[OUTCOME_TAGLESS],
           model.outcomes[OUTCOME_DUPLICATE],
           model.outcomes[OUTCOME_ROGUE]
           ));
    figure("lost numbers, timeouts taken, timeouts cancelled by a write", $sformatf(
           "%0d, %0d, %0d", model.lost_total, model.timeouts_taken, model.timeouts_cancelled));
    figure("APB reads and writes checked", $sformatf("%0d and %0d", reads_checked, writes_checked));
    figure("longest input tready stall under tvalid", $sformatf("%0d cycles", peak_stall));
    foreach (model.covered[name]) figure({"cover ", name}, $sformatf("%0d", model.covered[name]));
    figure("peak paced source FIFO fill", $sformatf("%0d beats", peak_fill));
  endtask

  function automatic void set_sinks(int ready_percent);
    foreach (setup.sink_mode[p]) setup.sink_mode[p] = SINK_PLAIN;
    setup.plain_ready_percent = ready_percent;
  endfunction

  // Ports grouped for redundancy: group g holds ports g x size to g x size + size - 1
  function automatic void group_ports(int s, int size, ref int members[$]);
    int width = (size > NUM_PORTS) ? NUM_PORTS : size;
    int g = s % (NUM_PORTS / width);
    members.delete();
    for (int i = 0; i < width; i++) members.push_back(g * width + i);
  endfunction

  // TESTS
  // AIMED STIMULUS
  // After the NBA updates of an edge, the cycle that has just begun
  function automatic longint current_cycle();
    return since_reset - RESET_EDGES;
  endfunction

  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  // A register write of the given kind timed to meet the decision of a frame already waiting for
  // its slot: STREAM_CONTROL and GEN_SEQ writes complete in the decision cycle, and a clear
  // completes at the edge that counts the decision's events.
  task automatic aim_write(int kind);
    mlw_frer_frame target = null;
    longint slot = -1;
    int lead = (kind == 2) ? 1 : 2;
    int counter;
    next_cycle();
    for (int p = 0; p < NUM_PORTS && target == null; p++) begin
      foreach (undecided[p].items[i]) begin
        mlw_frer_frame f = undecided[p].items[i];
        if (f.stream_valid && f.decision_cycle - lead >= current_cycle()) begin
          target = f;
          slot = f.decision_cycle;
          break;
        end
      end
    end

    // With few ports the slot comes too soon, so aim at a beat 2 that is being taken now
    for (int p = 0; p < NUM_PORTS && target == null; p++) begin
      if (arriving[p] != null && arriving[p].stream_valid && input_beats[p] == 2 &&
          s_axis_tvalid[p] && s_axis_tready[p]) begin
        slot = model.predict_slot(p, current_cycle());
        if (slot - lead >= current_cycle()) target = arriving[p];
      end
    end
    if (target == null) return;
    while (current_cycle() < slot - lead) next_cycle();
    case (kind)
      0: begin
        mlw_frer_stream stream = model.streams[target.stream];
        // A new algorithm restarts recovery, and a new history length alone refits it
        configure(target.stream, mlw_frer_function_e'(stream.function_code),
                  stream.match_algorithm ^ rng.chance(50), rng.range(2, 32), stream.timeout_ticks,
                  stream.take_tagless);
      end
      1: apb_write(stream_address(target.stream, REG_GEN_SEQ), rng.next32());
      default: begin
        counter = (model.streams[target.stream].function_code == FUNCTION_GENERATE) ?
            COUNT_GENERATED : COUNT_PASSED;
        apb_write(stream_address(target.stream, REG_COUNTER_BASE + 4 * counter), 0);
      end
    endcase
  endtask

  // A read whose setup cycle is the cycle before a waiting frame's slot. Kinds 0 and 1 read a RAM
  // counter, which takes the slot, kind 2 reads RESETS and kind 3 another register or a hole.
  task automatic aim_read(int kind);
    longint slot = -1;
    int value;
    int s = rng.range(0, NUM_STREAMS - 1);
    next_cycle();
    for (int p = 0; p < NUM_PORTS && slot < 0; p++) begin
      foreach (undecided[p].items[i]) begin
        if (undecided[p].items[i].decision_cycle - 1 >= current_cycle()) begin
          slot = undecided[p].items[i].decision_cycle;
          break;
        end
      end
    end
    if (slot < 0) return;
    while (current_cycle() < slot - 1) next_cycle();
    case (kind)
      0, 1: begin
        int counter = rng.range(0, NUM_COUNTERS - 2);
        if (counter >= COUNT_RESETS) counter++;
        apb_read(stream_address(s, REG_COUNTER_BASE + 4 * counter), value);
      end
      2: apb_read(stream_address(s, REG_COUNTER_BASE + 4 * COUNT_RESETS), value);
      default: begin
        case (rng.range(0, 3))
          0: apb_read(stream_address(s, REG_STREAM_CONTROL), value);
          1: apb_read(stream_address(s, REG_RECOVERY), value);
          2: apb_read(stream_address(NUM_STREAMS, REG_COUNTER_BASE), value);
          default: apb_read(REG_ID, value);
        endcase
      end
    endcase
  endtask

  // One frame of the last stream on the port that owns the tick cycles, decided in the tick cycle
  // that would take its timeout. A new number passes and reloads the timer, and a duplicate is
  // discarded before the reset.
  task automatic aim_tick_decision(bit duplicate);
    int s = NUM_STREAMS - 1;
    int p = (TICK_CYCLES - 1) % NUM_PORTS;
    int base = rng.range(0, 'hFFFF);
    int hits_before = model.hits("decision_in_timeout_tick");
    sources.settings.bubble_percent = 0;
    for (int attempt = 0; attempt < 8; attempt++) begin
      mlw_plan plan = new();
      longint tick;

      // Pass first, so the write to recover restarts recovery and the frame passes on TakeAny
      configure(s, FUNCTION_PASS, 1'b0, 16, 1);
      configure(s, FUNCTION_RECOVER, 1'b0, 16, 1);
      add_slot(plan, p, 0, make_frame(s, 1'b1, make_bytes(s, base, 24, 1'b1)));
      submit(plan);
      drain();
      tick = (model.streams[s].reload_cycle / TICK_CYCLES + 1) * TICK_CYCLES - 1;
      // Beat 2 of a 24-byte frame queued in cycle k is taken in k + 3, so its slot is the tick
      if (current_cycle() >= tick - 6) continue;
      while (current_cycle() < tick - 5) next_cycle();
      plan = new();
      add_slot(plan, p, 0, make_frame(s, 1'b1, make_bytes(s, duplicate ? base : base + 1, 24, 1'b1)));
      submit(plan);
      drain();
      if (model.hits("decision_in_timeout_tick") > hits_before) return;
    end
    fail("testbench: no decision could be placed in the tick cycle of a timeout");
  endtask

  // REDUNDANT STREAMS
  // Every stream recovers on a group of ports, half of them stripping, a quarter by match. Half
  // the streams start just below the sequence_number wrap.
  task automatic test_redundant(int group_size, int frames, mlw_copy_rules_t rules,
                                int ready_percent, bit short_history, string required[$]);
    mlw_plan plan = new();
    int members[$];
    set_sinks(ready_percent);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      mlw_frer_function_e function_code = (s % 2 == 0) ? FUNCTION_RECOVER : FUNCTION_RECOVER_STRIP;
      int history = short_history ? rng.range(1, 12) : rng.range(8, 32);
      if (s % 5 == 0) history = 32;
      if (short_history && s % 8 == 1) history = rng.range(0, 2);
      configure(s, function_code, s % 4 == 3, history, 0, s % 3 == 1);
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      int first = (s % 2 == 0) ? 'hFFFF - rng.range(0, frames / 2) : rng.range(0, 'hFFFF);
      group_ports(s, group_size, members);
      add_redundant(plan, s, members, first, frames, 0, rules);
    end
    submit(plan);
    finish_test(required);
  endtask

  // LINE RATE
  // Paced sources at 1 Gb/s with frames of 60 bytes or more and sinks always ready, so tready
  // must never drop under tvalid.
  task automatic test_line_rate(int frames, int min_length, int max_length);
    mlw_plan plan = new();
    mlw_copy_rules_t rules = default_rules();
    int members[$];
    set_sinks(100);
    setup.max_ingress_stall = 0;
    foreach (sources.settings.pace[p]) sources.settings.pace[p] = PACE_LINE;
    rules.min_length = min_length;
    rules.max_length = max_length;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      case (s % 4)
        0: configure(s, FUNCTION_RECOVER, 1'b0, 32);
        1: configure(s, FUNCTION_RECOVER_STRIP, 1'b0, 16);
        2: configure(s, FUNCTION_GENERATE, 1'b0, 32);
        default: configure(s, FUNCTION_RECOVER_STRIP, 1'b1, 32);
      endcase
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (s % 4 == 2) begin
        add_single(plan, s, 1'b1, s % NUM_PORTS, frames, 0, min_length, max_length);
      end else begin
        group_ports(s, 2, members);
        add_redundant(plan, s, members, rng.range(0, 'hFFFF), frames, 0, rules);
      end
    end
    submit(plan);
    finish_test('{"insert_extra_beat", "insert_same_beats", "duplicate_vector", "strip_fewer_beats"});
  endtask

  // GENERATE, PASS AND UNMARKED FRAMES
  // Generate streams are sent on two ports, so their numbers follow the decision slots. Short
  // lengths cover every last-beat fill with and without the extra output beat.
  task automatic test_generate(int frames);
    mlw_plan plan = new();
    set_sinks(75);
    sources.settings.burst_gap_max = 3;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      case (s % 4)
        0, 1: configure(s, FUNCTION_GENERATE, s % 8 == 1, rng.range(0, 40));
        2: configure(s, FUNCTION_PASS, 1'b0, 32);
        default: configure(s, FUNCTION_RECOVER_STRIP, 1'b0, 32);
      endcase
      if (s % 8 == 0) apb_write(stream_address(s, REG_GEN_SEQ), 'hFFFF_FFF0 | rng.range(0, 15));
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int copy = 0; copy < 2; copy++) begin
        int p = (s + copy * (NUM_PORTS / 2 + 1)) % NUM_PORTS;
        case (s % 4)
          0, 1: add_single(plan, s, 1'b1, p, frames, 0, 1, 48);
          2: add_single(plan, s, 1'b1, p, frames / 2, 0, 1, 300, 50);
          default: add_single(plan, s, 1'b0, p, frames / 2, 0, 1, 300, 50);
        endcase
      end
    end
    submit(plan);
    finish_test('{
                "generate_short",
                "generate_wrap",
                "vlan_generated",
                "insert_extra_beat",
                "insert_same_beats",
                "pass_function",
                "stream_not_valid",
                "output_backpressure"
                });
  endtask

  // TAGLESS FRAMES
  task automatic test_tagless(int frames);
    mlw_copy_rules_t rules = default_rules();
    rules.tagless_percent = 35;
    rules.min_length = 1;
    rules.max_length = 200;
    test_redundant(2, frames, rules, 80, 1'b0, '{
                   "tagless_short_with_type", "tagless_discarded", "tagless_taken", "duplicate_vector"});
  endtask

  // RESET TIMEOUT
  // Rounds of traffic separated by silences around the timeout, many of them within a few cycles
  // of the tick that takes the reset. The model knows the tick cycles, so every outcome is exact.
  task automatic test_reset_timeout(int rounds);
    int next_sequence[NUM_STREAMS];
    int timeout[NUM_STREAMS];
    int members[$];
    mlw_copy_rules_t rules = default_rules();
    set_sinks(90);
    rules.loss_percent = 5;
    rules.jitter_span = 2;
    rules.max_length = 120;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      timeout[s] = (s % 4 == 0) ? 0 : rng.range(1, 3);
      configure(s, (s % 2 == 0) ? FUNCTION_RECOVER : FUNCTION_RECOVER_STRIP, s % 3 == 2, 16,
                timeout[s]);
      next_sequence[s] = rng.range(0, 'hFFFF);
    end
    for (int round = 0; round < rounds; round++) begin
      mlw_plan plan = new();
      int silence;
      int value;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        int count;
        if (!rng.chance(60)) continue;
        count = rng.range(1, 6);

        // Sometimes restart from an old number, which only a recovery reset lets through
        if (rng.chance(15)) next_sequence[s] = (next_sequence[s] - rng.range(1, 40)) & 'hFFFF;
        group_ports(s, 2, members);
        add_redundant(plan, s, members, next_sequence[s], count, 0, rules);
        next_sequence[s] = (next_sequence[s] + count) & 'hFFFF;
      end
      submit(plan);
      drain();
      case (rng.range(0, 3))
        0: silence = rng.range(0, 900);
        1: silence = TICK_CYCLES * rng.range(1, 3) + rng.range(-12, 12);
        2: silence = rng.range(0, 4 * TICK_CYCLES);
        default: silence = TICK_CYCLES - 64 + rng.range(-40, 40);
      endcase
      if (silence > 0) repeat (silence) @(posedge clk);
      apb_read(stream_address(rng.range(0, NUM_STREAMS - 1), REG_COUNTER_BASE + 4 * COUNT_RESETS), value);
      apb_read(stream_address(rng.range(0, NUM_STREAMS - 1), REG_RECOVERY), value);
    end
    aim_tick_decision(1'b0);
    aim_tick_decision(1'b1);
    finish_test('{"timeout", "decision_in_timeout_tick", "take_any", "duplicate_vector"});
  endtask

  // REGISTERS
  task automatic test_registers();
    int value;
    int last = stream_address(NUM_STREAMS - 1, 0);
    int holes[8];
    int members[$];
    mlw_plan plan = new();
    mlw_copy_rules_t rules = default_rules();

    // Reset values, identity and the unmapped holes
    read_all_registers();
    holes = '{'h0008, 'h000C, 'h0080, 'h00FC, 'h012C, 'h013C, last + 'h40, 'hFFFC};
    foreach (holes[i]) begin
      apb_read(holes[i], value);
      apb_write(holes[i], 'h1234_5678);
    end
    apb_read('h0001, value);
    apb_read('h0003, value);

    // Read-only registers refuse writes and keep their value
    apb_write(REG_ID, 0);
    apb_write(REG_BUILD, 0);
    apb_write(stream_address(1, REG_RECOVERY), 'h0000_1234);
    apb_read(stream_address(1, REG_RECOVERY), value);

    // Field widths, the history length limits and unused bits
    apb_write(stream_address(0, REG_STREAM_CONTROL), 'hFFFF_FFFF);
    apb_write(stream_address(1, REG_STREAM_CONTROL), 'h0000_00FF);
    apb_write(stream_address(2, REG_STREAM_CONTROL), 'h1234_2106);
    apb_write(stream_address(3, REG_STREAM_CONTROL) + 2, 'h0000_0102);
    apb_write(stream_address(0, REG_GEN_SEQ), 'hFFFF_FFFF);
    apb_write(stream_address(1, REG_GEN_SEQ) + 1, 'h8000_7FFF);
    for (int s = 0; s < 4; s++) begin
      apb_read(stream_address(s, REG_STREAM_CONTROL), value);
      apb_read(stream_address(s, REG_GEN_SEQ), value);
    end
    for (int history = 0; history < 64; history += 7) begin
      apb_write(stream_address(NUM_STREAMS - 1, REG_STREAM_CONTROL), control_word(
                FUNCTION_RECOVER, 1'b0, history, 0));
      apb_read(stream_address(NUM_STREAMS - 1, REG_STREAM_CONTROL), value);
    end

    // Counters count, clear on a write of any value and keep the rest
    for (int s = 0; s < NUM_STREAMS; s++) configure(s, FUNCTION_RECOVER, 1'b0, 8);
    configure(0, FUNCTION_GENERATE, 1'b0, 8);
    rules.tagless_percent = 10;
    for (int s = 1; s < NUM_STREAMS; s++) begin
      group_ports(s, 2, members);
      add_redundant(plan, s, members, 100, 40, 0, rules);
    end
    add_single(plan, 0, 1'b1, 0, 20, 0, 12, 64);
    submit(plan);
    drain();
    read_all_registers();
    for (int s = 0; s < NUM_STREAMS; s += 3) begin
      apb_write(stream_address(s, REG_COUNTER_BASE + 4 * (s % NUM_COUNTERS)), s);
    end
    apb_write(stream_address(1, REG_COUNTER_BASE + 4 * COUNT_PASSED), 0);
    apb_write(stream_address(1, REG_COUNTER_BASE + 4 * COUNT_DISCARDED), 'hFFFF_FFFF);

    // Back-to-back transfers with psel held high
    u_apb.back_to_back = 1'b1;
    for (int i = 0; i < 12; i++) begin
      int s = rng.range(0, NUM_STREAMS - 1);
      if (i % 3 == 2) apb_write(stream_address(s, REG_GEN_SEQ), rng.next32());
      else apb_read(stream_address(s, 4 * rng.range(0, 10)), value);
    end
    u_apb.end_burst();
    finish_test();
  endtask

  // RESET UNDER TRAFFIC
  // Each reset cuts frames on both sides. After it, the pending frames offer a beat in the first
  // cycle and an APB transfer starts there too.
  task automatic test_reset_traffic(int resets, int frames);
    mlw_copy_rules_t rules = default_rules();
    int members[$];
    set_sinks(70);

    // Without bubbles every source has its first beat up by the first cycle after reset
    sources.settings.bubble_percent = 0;
    for (int round = 0; round <= resets; round++) begin
      mlw_plan plan = new();
      int value;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        group_ports(s, 2, members);
        if (s % 4 == 1) add_single(plan, s, 1'b1, members[0], frames / 2, 0, 1, 200);
        else add_redundant(plan, s, members, rng.range(0, 'hFFFF), frames, 0, rules);
      end
      submit(plan);

      // The first transfer after a reset configures stream 0, whose frames are already arriving
      configure(0, FUNCTION_RECOVER_STRIP, 1'b0, 32);
      for (int s = 1; s < NUM_STREAMS; s++) begin
        configure(s, (s % 4 == 1) ? FUNCTION_GENERATE : FUNCTION_RECOVER, s % 3 == 0, 24);
      end
      if (round == resets) break;
      repeat (rng.range(200, 3000)) @(posedge clk);
      #(CLOCK_PERIOD * 0.3);
      rst_n = 1'b0;
      sources.clear();
      repeat (rng.range(1, 4)) @(posedge clk);
      #(CLOCK_PERIOD * 0.4);
      rst_n = 1'b1;

      // Frames queued now are offered while the block is still in reset
      plan = new();
      for (int p = 0; p < NUM_PORTS; p++) add_single(plan, 0, 1'b1, p, 2, 0, 18, 40, 100);
      submit(plan);
      @(negedge clk iff since_reset == RESET_EDGES);
      apb_read(stream_address(0, REG_RECOVERY), value);
    end
    if (first_cycle_transfers < resets) begin
      fail($sformatf("%0d of %0d APB transfers started in the first cycle after a reset",
                     first_cycle_transfers, resets));
    end
    if (first_cycle_beats < resets * NUM_PORTS) begin
      fail($sformatf("only %0d first beats were taken in the first cycle after %0d resets (no tvalid at reset:port%s)",
                     first_cycle_beats, resets, first_cycle_idle));
    end
    finish_test('{"first_cycle_beat", "first_cycle_transfer", "reset_cuts_frame"});
  endtask

  // REGISTER WRITES UNDER TRAFFIC
  // STREAM_CONTROL, GEN_SEQ and counter writes land on busy streams at random cycles, some of them
  // in the cycle of a decision of the same stream.
  task automatic test_control_writes(int frames, int writes);
    mlw_plan plan = new();
    mlw_copy_rules_t rules = default_rules();
    int members[$];
    set_sinks(80);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      configure(s, (s % 3 == 0) ? FUNCTION_GENERATE : FUNCTION_RECOVER, s % 4 == 3, 16, 1);
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      group_ports(s, 2, members);
      if (s % 3 == 0) begin
        add_single(plan, s, 1'b1, members[0], frames, 0, 12, 100);
        add_single(plan, s, 1'b1, members[1], frames, 0, 12, 100);
      end else begin
        add_redundant(plan, s, members, rng.range(0, 'hFFFF), frames, 0, rules);
      end
    end
    submit(plan);
    for (int i = 0; i < writes; i++) begin
      int s = rng.range(0, NUM_STREAMS - 1);
      int value;
      repeat (rng.range(0, 40)) @(posedge clk);
      if (i % 4 == 0) begin
        aim_write(i / 4 % 3);
        continue;
      end
      case (rng.range(0, 5))
        0: configure(s, (s % 3 == 0) ? FUNCTION_GENERATE : mlw_frer_function_e'(rng.range(2, 3)),
                     rng.chance(30), rng.range(1, 32), rng.range(0, 2));
        1: apb_write(stream_address(s, REG_GEN_SEQ), rng.next32());
        2: apb_write(stream_address(s, REG_COUNTER_BASE + 4 * rng.range(0, NUM_COUNTERS - 1)), 0);
        default: apb_read(stream_address(s, 4 * rng.range(0, 10)), value);
      endcase
    end
    finish_test('{"control_write_meets_decision", "sequence_write_meets_decision",
                  "clear_meets_event"});
  endtask

  // LOST AFTER A RECOVERY RESET
  // The positions older than the first frame after a reset count as lost when they leave the
  // history, and so do numbers that passed before the reset when the first frame is a late copy.
  // Each expected LOST below is worked out by hand from the vector rule.
  task automatic send_numbers(int s, int p, int numbers[$]);
    foreach (numbers[i]) begin
      mlw_plan plan = new();
      add_slot(plan, p, 0, make_frame(s, 1'b1, make_bytes(s, numbers[i], 64, 1'b1)));
      submit(plan);
      drain();
    end
  endtask

  task automatic expect_counter(int s, mlw_frer_counter_e counter, int expected, string what);
    int value;
    apb_read(stream_address(s, REG_COUNTER_BASE + 4 * int'(counter)), value);
    if (value != expected) begin
      fail($sformatf("%s: %s of stream %0d reads %0d, expected %0d", what, counter.name(), s,
                     value, expected));
    end
  endtask

  task automatic test_lost_after_reset();
    int s = 1;
    int p = NUM_PORTS - 1;
    set_sinks(100);

    // Timeout with a late copy first after it (history 3). The timeout is armed only by a write
    // that keeps the state, so no tick falls between the frames of one step.
    configure(s, FUNCTION_RECOVER, 1'b0, 3, 0);
    send_numbers(s, p, '{1, 0, 3});
    expect_counter(s, COUNT_LOST, 1, "before the timeout");
    configure(s, FUNCTION_RECOVER, 1'b0, 3, 1);
    repeat (3 * TICK_CYCLES) @(posedge clk);
    expect_counter(s, COUNT_RESETS, 1, "after the timeout");
    configure(s, FUNCTION_RECOVER, 1'b0, 3, 0);
    apb_write(stream_address(s, REG_COUNTER_BASE + 4 * COUNT_LOST), 0);
    send_numbers(s, p, '{2, 4});
    expect_counter(s, COUNT_LOST, 2, "late first frame 2 then 4");
    send_numbers(s, p, '{6});
    expect_counter(s, COUNT_LOST, 3, "then 6, with 3 passed before the timeout");

    // Restart by a STREAM_CONTROL write (history 4)
    configure(s, FUNCTION_PASS, 1'b0, 4);
    configure(s, FUNCTION_RECOVER, 1'b0, 4);
    apb_write(stream_address(s, REG_COUNTER_BASE + 4 * COUNT_LOST), 0);
    send_numbers(s, p, '{10, 12});
    expect_counter(s, COUNT_LOST, 2, "10 then 12 after a restart");
    send_numbers(s, p, '{13});
    expect_counter(s, COUNT_LOST, 3, "then 13");

    // A restart between the two copies of one number lets both pass
    send_numbers(s, p, '{14});
    configure(s, FUNCTION_RECOVER, 1'b1, 4);
    send_numbers(s, p, '{14});
    expect_counter(s, COUNT_DISCARDED, 0, "second copy of 14 after a restart");
    finish_test('{"timeout", "take_any", "lost", "late_pass"});
  endtask

  // COUNTER READS TAKING DECISION SLOTS
  // Generate streams on two ports number their frames in decision order, so a slot taken by a read
  // shows in the numbers. Reads of RESETS, of other registers and of holes take no slot.
  task automatic test_counter_reads(int frames, int reads);
    mlw_plan plan = new();
    mlw_copy_rules_t rules = default_rules();
    int members[$];
    set_sinks(90);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      configure(s, (s % 2 == 0) ? FUNCTION_GENERATE : FUNCTION_RECOVER, s % 4 == 3, 16);
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      group_ports(s, 2, members);
      if (s % 2 == 0) begin
        add_single(plan, s, 1'b1, members[0], frames, 0, 12, 80);
        add_single(plan, s, 1'b1, members[1], frames, 0, 12, 80);
      end else begin
        add_redundant(plan, s, members, rng.range(0, 'hFFFF), frames, 0, rules);
      end
    end
    submit(plan);
    for (int i = 0; i < reads; i++) begin
      repeat (rng.range(0, 12)) @(posedge clk);
      aim_read(i % 4);
    end
    finish_test('{"read_takes_slot", "read_delays_decision", "read_leaves_slot"});
  endtask

  // OUTPUT STALL BOUND
  // Sinks are always ready and the sources leave many bubbles, so frames often wait on their own
  // input beats and every edit meets a late last beat.
  task automatic test_stall_bound(int frames);
    mlw_plan plan = new();
    mlw_copy_rules_t rules = default_rules();
    int members[$];
    set_sinks(100);
    check_start = 1'b1;
    sources.settings.bubble_percent = 35;
    sources.settings.burst_gap_max = 3;
    rules.min_length = 1;
    rules.max_length = 160;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      case (s % 4)
        0: configure(s, FUNCTION_RECOVER, 1'b0, 16);
        1: configure(s, FUNCTION_RECOVER_STRIP, 1'b0, 16);
        2: configure(s, FUNCTION_GENERATE, 1'b0, 16);
        default: configure(s, FUNCTION_RECOVER_STRIP, 1'b1, 16);
      endcase
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      group_ports(s, 2, members);
      if (s % 4 == 2) add_single(plan, s, 1'b1, members[s % 2], frames, 0, 1, 160);
      else add_redundant(plan, s, members, rng.range(0, 'hFFFF), frames, 0, rules);
    end
    submit(plan);
    finish_test('{"strip_fewer_beats", "strip_same_beats", "insert_extra_beat", "insert_same_beats",
                  "vlan_recovered"});
  endtask

  // TIMEOUT MEETING A STREAM_CONTROL WRITE
  // A write that changes the algorithm lands one cycle before, in, or one cycle after the tick
  // cycle in which the stream's timeout is due. Only the write after the tick leaves a reset
  // counted in RESETS.
  task automatic test_timeout_control_write();
    int s = NUM_STREAMS - 1;
    int p = NUM_PORTS - 1;
    int base = rng.range(0, 'hF000);
    int offsets[$] = '{0, -1, 1};
    set_sinks(100);
    foreach (offsets[i]) begin
      int written;
      int value;
      int taken_before = model.timeouts_taken;
      int cancelled_before = model.timeouts_cancelled;
      longint tick;
      longint landing;

      // Restart with a two-tick timeout, so the tick is far enough off to aim at
      configure(s, FUNCTION_PASS, 1'b0, 8, 0);
      configure(s, FUNCTION_RECOVER, 1'b0, 8, 2);
      apb_write(stream_address(s, REG_COUNTER_BASE + 4 * COUNT_RESETS), 0);
      send_numbers(s, p, '{base + i});
      expect_counter(s, COUNT_PASSED, 2 * i + 1, "first frame after the restart");
      tick = ((model.streams[s].reload_cycle + 1) / TICK_CYCLES + 2) * TICK_CYCLES - 1;
      if (current_cycle() >= tick - 4) fail("testbench: the timeout tick came before the write");

      // Setup two cycles ahead, so the write completes at the end of the landing cycle
      landing = tick + offsets[i];
      while (current_cycle() < landing - 2) next_cycle();
      written = control_word(FUNCTION_RECOVER, 1'b1, 12, 3);
      configure(s, FUNCTION_RECOVER, 1'b1, 12, 3);
      case (offsets[i])
        0: begin
          if (model.timeouts_cancelled != cancelled_before + 1 || model.timeouts_taken != taken_before) begin
            fail($sformatf("write landing in tick cycle %0d: the model did not cancel the timeout", tick));
          end
          expect_counter(s, COUNT_RESETS, 0, "write in the tick cycle of the timeout");
        end
        -1: begin
          if (model.timeouts_cancelled != cancelled_before || model.timeouts_taken != taken_before) begin
            fail($sformatf("write landing before tick cycle %0d: the model saw a timeout", tick));
          end
          expect_counter(s, COUNT_RESETS, 0, "write in the cycle before the tick");
        end
        default: begin
          if (model.timeouts_taken != taken_before + 1) begin
            fail($sformatf("write landing after tick cycle %0d: the model took no timeout", tick));
          end
          expect_counter(s, COUNT_RESETS, 1, "write in the cycle after the tick");
        end
      endcase

      // Written value in force and recovery restarted
      apb_read(stream_address(s, REG_STREAM_CONTROL), value);
      if (value != written) begin
        fail($sformatf("STREAM_CONTROL of stream %0d reads %08h after the write, expected %08h",
                       s, value, written));
      end
      apb_read(stream_address(s, REG_RECOVERY), value);
      if (value != 32'h0001_FFFF) begin
        fail($sformatf("RECOVERY of stream %0d reads %08h after the restart, expected 0001FFFF", s,
                       value));
      end

      // TakeAny holds the timer, so no reset follows until a frame passes
      repeat (4 * TICK_CYCLES) @(posedge clk);
      expect_counter(s, COUNT_RESETS, (offsets[i] > 0) ? 1 : 0, "silence with TakeAny set");

      // The written timeout of three ticks runs from the next pass
      send_numbers(s, p, '{base + 100 + i});
      tick = ((model.streams[s].reload_cycle + 1) / TICK_CYCLES + 3) * TICK_CYCLES - 1;
      while (current_cycle() < tick - 8) next_cycle();
      expect_counter(s, COUNT_RESETS, (offsets[i] > 0) ? 1 : 0, "just before the written timeout");
      while (current_cycle() < tick + 2) next_cycle();
      expect_counter(s, COUNT_RESETS, (offsets[i] > 0) ? 2 : 1, "after the written timeout");
    end
    finish_test('{"timeout_meets_control_write", "timeout", "take_any"});
  endtask

  task automatic run_test(string name);
    mlw_copy_rules_t rules = default_rules();
    case (name)
      "redundant_pairs": begin
        test_redundant(2, 300, rules, 70, 1'b0, '{
                       "take_any",
                       "vlan_recovered",
                       "duplicate_vector",
                       "duplicate_match",
                       "late_pass",
                       "jump",
                       "lost",
                       "wrap",
                       "match_out_of_order",
                       "strip_fewer_beats",
                       "strip_same_beats",
                       "output_backpressure"
                       });
      end
      "redundant_triples": begin
        rules.loss_percent = 15;
        rules.duplicate_percent = 10;
        rules.jitter_percent = 30;
        rules.jitter_span = 12;
        rules.far_percent = 3;
        rules.far_span = 40;
        rules.max_length = 1518;
        test_redundant(3, 240, rules, 60, 1'b1, '{
                       "rogue_ahead", "rogue_behind", "history_two", "wrap", "duplicate_match"});
      end
      "burst_full_rate": begin
        rules.min_length = 1;
        rules.max_length = 64;
        sources.settings.burst_gap_max = 0;
        sources.settings.bubble_percent = 0;
        test_redundant(2, 300, rules, 100, 1'b0, '{"duplicate_vector", "strip_fewer_beats"});
      end
      "line_rate": test_line_rate(120, 60, 1518);
      "line_rate_short": test_line_rate(150, 60, 66);
      "slow_sinks": begin
        rules.max_length = 1518;
        rules.jumbo_percent = 3;

        // A first beat can wait for a jumbo frame to leave through a slow sink
        setup.max_ingress_stall = 1_000_000;
        test_redundant(2, 60, rules, 15, 1'b0, '{"jumbo", "output_backpressure", "input_stall"});
      end
      "generate": test_generate(120);
      "tagless": test_tagless(200);
      "reset_timeout": test_reset_timeout(60);
      "apb_registers": test_registers();
      "reset_traffic": test_reset_traffic(6, 60);
      "control_writes": test_control_writes(150, 300);
      "lost_after_reset": test_lost_after_reset();
      "counter_reads": test_counter_reads(120, 200);
      "stall_bound": test_stall_bound(150);
      "timeout_control_write": test_timeout_control_write();
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask

  // TEST SELECTION
  initial begin
    rst_n = 1'b1;
    armed = 1'b0;
    watchdog_limit = 1_000_000;
    if (active) begin
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      if (!$value$plusargs("TEST=%s", test)) test = "none";
      test_name = {BUILD_NAME, "_", test};
      rng = new(longint'(seed) + 11);
      setup = new(NUM_PORTS);
      sources = new(NUM_PORTS, seed);
      model = new(NUM_PORTS, NUM_STREAMS, USER_W);
      set_sinks(100);
      sources.settings.burst_gap_max = 6;
      sources.settings.bubble_percent = 5;
      clear_scoreboard();
      $display("%s: seed %0d", test_name, seed);
    end
    #1;
    rst_n = 1'b0;
    if (active) begin
      @(posedge clk);
      armed <= 1'b1;
      repeat (3) @(posedge clk);
      release_reset();
      run_test(test);
    end
  end

endmodule
