// Directed unit tests of the replication engine on the small build, checked against the specification's rules.
module mlw_frer_tb;

  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned NUM_STREAMS = 4;
  localparam int unsigned USER_W = 1;
  localparam int unsigned STREAM_W = 2;
  localparam int unsigned TUSER_W = USER_W + 1 + STREAM_W;
  localparam int unsigned TICK_CYCLES = 1024;
  localparam int unsigned STALL_BOUND = 2;  // cycles after the input tlast

  localparam int unsigned PASSED = 0;
  localparam int unsigned DISCARDED = 1;
  localparam int unsigned OUT_OF_ORDER = 2;
  localparam int unsigned ROGUE = 3;
  localparam int unsigned LOST = 4;
  localparam int unsigned TAGLESS = 5;
  localparam int unsigned RESETS = 6;
  localparam int unsigned GENERATED = 7;

  typedef enum int {
    EDIT_NONE,
    EDIT_INSERT,
    EDIT_STRIP,
    EDIT_DROP
  } edit_e;

  class frame_c;
    byte unsigned bytes[$];
    bit [TUSER_W-1:0] user;
    int port;
    longint header_cycle;
    longint decision_cycle;  // earliest decision cycle
    longint last_cycle = -1;  // input tlast taken
    bit decided;
    edit_e edit;
    bit [15:0] sequence_number;
  endclass

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic [NUM_PORTS-1:0] s_axis_tvalid;
  logic [NUM_PORTS-1:0] s_axis_tready;
  logic [NUM_PORTS-1:0][63:0] s_axis_tdata;
  logic [NUM_PORTS-1:0][7:0] s_axis_tkeep;
  logic [NUM_PORTS-1:0] s_axis_tlast;
  logic [NUM_PORTS-1:0][TUSER_W-1:0] s_axis_tuser;
  logic [NUM_PORTS-1:0] m_axis_tvalid;
  logic [NUM_PORTS-1:0] m_axis_tready;
  logic [NUM_PORTS-1:0][63:0] m_axis_tdata;
  logic [NUM_PORTS-1:0][7:0] m_axis_tkeep;
  logic [NUM_PORTS-1:0] m_axis_tlast;
  logic [NUM_PORTS-1:0][TUSER_W-1:0] m_axis_tuser;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  mlw_frer #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS),
      .USER_W     (USER_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  // TEST STATE
  string test_name;
  int failures = 0;
  longint cycle = -1;  // 0 is the first cycle after reset
  int edges_since_release = 0;
  int source_gap_percent = 0;  // chance of tvalid low on a beat
  int sink_stall_percent = 0;  // chance of m_axis_tready low
  int tready_low_run[NUM_PORTS];
  int tready_low_longest = 0;

  task automatic fail(string message);
    failures++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // REFERENCE STATE, from the specification
  bit [1:0] model_function[NUM_STREAMS];
  bit model_match[NUM_STREAMS];
  bit model_take_tagless[NUM_STREAMS];
  int model_history_length[NUM_STREAMS];
  int model_timeout[NUM_STREAMS];
  bit [15:0] model_gen_seq[NUM_STREAMS];
  bit model_take_any[NUM_STREAMS];
  bit [15:0] model_recovered[NUM_STREAMS];
  bit [31:0] model_history[NUM_STREAMS];
  int model_timer[NUM_STREAMS];
  longint unsigned model_counter[NUM_STREAMS][8];
  longint unsigned events_now[NUM_STREAMS][8];
  longint unsigned events_before[NUM_STREAMS][8];
  bit passed_now[NUM_STREAMS];
  bit decided_now[NUM_STREAMS];
  longint last_pass_cycle[NUM_STREAMS];
  longint last_control_write_cycle[NUM_STREAMS];
  int writes_meeting_decisions = 0;

  frame_c arriving[NUM_PORTS];
  frame_c expected[NUM_PORTS][$];  // frames of a port in arrival order
  frame_c undecided[NUM_PORTS][$];
  longint last_decision[NUM_PORTS];
  byte unsigned leaving[NUM_PORTS][$];
  bit [TUSER_W-1:0] leaving_user[NUM_PORTS];
  int frames_out[NUM_PORTS];
  int frames_dropped;

  function automatic void recovery_reset(int stream);
    model_take_any[stream]  = 1'b1;
    model_recovered[stream] = 16'hFFFF;
    model_history[stream]   = '0;
  endfunction

  function automatic void model_reset();
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      model_function[stream] = 0;
      model_match[stream] = 0;
      model_take_tagless[stream] = 0;
      model_history_length[stream] = 32;
      model_timeout[stream] = 0;
      model_gen_seq[stream] = 0;
      model_timer[stream] = 0;
      recovery_reset(stream);
      for (int index = 0; index < 8; index++) begin
        model_counter[stream][index] = 0;
        events_now[stream][index] = 0;
        events_before[stream][index] = 0;
      end
    end
    read_setup_before = 1'b0;
    deferred_before = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      slot_lost[port] = 1'b0;
      arriving[port] = null;
      expected[port].delete();
      undecided[port].delete();
      last_decision[port] = -1;
      leaving[port].delete();
    end
  endfunction

  function automatic void count(int stream, int index, int amount);
    events_now[stream][index] += amount;
    model_counter[stream][index] += amount;
    if (model_counter[stream][index] > 64'hFFFF_FFFF) model_counter[stream][index] = 64'hFFFF_FFFF;
  endfunction

  // A VLAN tag in bytes 12 to 15 moves the R-TAG from byte 12 to byte 16
  function automatic int rtag_offset(frame_c frame);
    if (frame.bytes.size() >= 14 && ({frame.bytes[12], frame.bytes[13]} == 16'h8100 ||
                                     {frame.bytes[12], frame.bytes[13]} == 16'h88A8)) begin
      return 16;
    end
    return 12;
  endfunction

  function automatic bit frame_has_rtag(frame_c frame);
    int offset = rtag_offset(frame);
    return frame.bytes.size() >= offset + 6 && frame.bytes[offset] == 8'hF1 &&
        frame.bytes[offset+1] == 8'hC1;
  endfunction

  // One decision, as the recovery tables of the specification give it
  function automatic void decide(frame_c frame);
    int stream = int'(frame.user[STREAM_W-1:0]);
    bit [15:0] seq;
    int delta;
    int distance;
    int length = model_history_length[stream];

    frame.decided = 1'b1;
    frame.edit = EDIT_NONE;
    decided_now[stream] = 1'b1;
    if ($test$plusargs("debug"))
      $display(
          "model cycle %0d port %0d stream %0d seq %0d",
          cycle,
          frame.port,
          stream,
          {
            frame.bytes[16], frame.bytes[17]
          }
      );
    if (!frame.user[STREAM_W]) return;

    case (model_function[stream])
      1: begin
        if (frame.bytes.size() >= rtag_offset(frame)) begin
          frame.edit = EDIT_INSERT;
          frame.sequence_number = model_gen_seq[stream];
          model_gen_seq[stream]++;
          count(stream, GENERATED, 1);
        end
      end
      2, 3: begin
        if (!frame_has_rtag(frame)) begin
          count(stream, TAGLESS, 1);
          if (!model_take_tagless[stream]) frame.edit = EDIT_DROP;
          return;
        end
        seq = {frame.bytes[rtag_offset(frame)+4], frame.bytes[rtag_offset(frame)+5]};
        delta = int'($signed(seq - model_recovered[stream]));
        distance = delta < 0 ? -delta : delta;
        if (model_take_any[stream]) begin
          model_take_any[stream]  = 1'b0;
          model_recovered[stream] = seq;
          model_history[stream]   = 32'd1;
          count(stream, PASSED, 1);
        end else if (model_match[stream]) begin
          if (delta == 0) begin
            frame.edit = EDIT_DROP;
            count(stream, DISCARDED, 1);
          end else begin
            model_recovered[stream] = seq;
            count(stream, PASSED, 1);
            if (delta != 1) count(stream, OUT_OF_ORDER, 1);
          end
        end else if (distance >= length) begin
          frame.edit = EDIT_DROP;
          count(stream, ROGUE, 1);
        end else if (delta <= 0) begin
          if (model_history[stream][-delta]) begin
            frame.edit = EDIT_DROP;
            count(stream, DISCARDED, 1);
          end else begin
            model_history[stream][-delta] = 1'b1;
            count(stream, PASSED, 1);
            count(stream, OUT_OF_ORDER, 1);
          end
        end else begin
          // Shift one position at a time, counting each unset bit that leaves the history
          for (int step = 0; step < delta; step++) begin
            if (!model_history[stream][length-1]) count(stream, LOST, 1);
            model_history[stream] = model_history[stream] << 1;
            if (length < 32) model_history[stream][length] = 1'b0;
          end
          model_history[stream][0] = 1'b1;
          model_recovered[stream]  = seq;
          count(stream, PASSED, 1);
          if (delta != 1) count(stream, OUT_OF_ORDER, 1);
        end
        if (frame.edit != EDIT_DROP) begin
          passed_now[stream] = 1'b1;
          last_pass_cycle[stream] = cycle;
          model_timer[stream] = model_timeout[stream];
          if (model_function[stream] == 3) frame.edit = EDIT_STRIP;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void expected_bytes(frame_c frame, ref byte unsigned result[$]);
    result = frame.bytes;
    case (frame.edit)
      EDIT_INSERT: begin
        byte unsigned tag[6];
        tag = '{
            8'hF1,
            8'hC1,
            8'h00,
            8'h00,
            frame.sequence_number[15:8],
            frame.sequence_number[7:0]
        };
        for (int index = 5; index >= 0; index--) result.insert(rtag_offset(frame), tag[index]);
      end
      EDIT_STRIP: begin
        for (int index = 0; index < 6; index++) result.delete(rtag_offset(frame));
      end
      default: ;
    endcase
  endfunction

  // APB write seen completing this cycle, applied to the model after the cycle's decision
  bit apb_write_now;
  bit [15:0] apb_write_address;
  bit [31:0] apb_write_data;

  function automatic void model_write(bit [15:0] address, bit [31:0] data);
    int stream;
    int word;
    if (address < 16'h0100) return;
    stream = (address - 16'h0100) / 16'h40;
    word   = (address % 16'h40) / 4;
    case (word)
      0: begin
        bit restart = model_function[stream] != data[1:0] || model_match[stream] != data[2];
        int old_length = model_history_length[stream];
        last_control_write_cycle[stream] = cycle;
        model_function[stream] = data[1:0];
        model_match[stream] = data[2];
        model_take_tagless[stream] = data[3];
        model_history_length[stream] = data[13:8] < 2 ? 2 : data[13:8] > 32 ? 32 : int'(data[13:8]);
        model_timeout[stream] = data[31:16];
        model_timer[stream] = model_timeout[stream];
        if (restart) begin
          recovery_reset(stream);
        end else begin
          for (int position = old_length; position < model_history_length[stream]; position++) begin
            if (!model_take_any[stream]) model_history[stream][position] = 1'b1;
          end
          for (int position = model_history_length[stream]; position < 32; position++) begin
            model_history[stream][position] = 1'b0;
          end
        end
      end
      1: model_gen_seq[stream] = data[15:0];
      3, 4, 5, 6, 7, 8, 9, 10: begin
        model_counter[stream][word-3] = events_now[stream][word-3] + events_before[stream][word-3];
      end
      default: ;
    endcase
  endfunction

  // Counter addresses, and the value a read of one must return
  bit read_setup_before;  // RAM counter read set up in the cycle before
  bit deferred_before;  // that cycle's read took the slot after its own
  bit slot_lost[NUM_PORTS];
  longint unsigned read_expected;

  function automatic int counter_stream(bit [15:0] address);
    return (int'(address) - 'h100) / 'h40;
  endfunction

  function automatic int counter_index(bit [15:0] address);
    return (int'(address) % 'h40) / 4 - 3;
  endfunction

  function automatic bit counter_address(bit [15:0] address);
    return address >= 16'h0100 && counter_stream(address) < NUM_STREAMS &&
        counter_index(address) inside {[0 : 7]};
  endfunction

  function automatic bit ram_counter_address(bit [15:0] address);
    return counter_address(address) && counter_index(address) != RESETS;
  endfunction

  // CYCLE BY CYCLE CHECK
  always @(posedge clk) begin
    if (!rst_n) begin
      edges_since_release = 0;
      cycle = -1;
    end else if (cycle < 0) begin
      edges_since_release++;
      if (edges_since_release == 3) begin
        cycle = 0;
        model_reset();
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (s_axis_tready[port]) fail($sformatf("tready high on port %0d in reset", port));
        if (m_axis_tvalid[port]) fail($sformatf("tvalid high on port %0d in reset", port));
      end
      if (pready) fail("pready high in reset");
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        for (int index = 0; index < 8; index++) begin
          events_before[stream][index] = events_now[stream][index];
          events_now[stream][index] = 0;
        end
        passed_now[stream]  = 1'b0;
        decided_now[stream] = 1'b0;
      end

      // Input beats
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!s_axis_tready[port]) begin
          tready_low_run[port]++;
          if (tready_low_run[port] > tready_low_longest) tready_low_longest = tready_low_run[port];
        end else begin
          tready_low_run[port] = 0;
        end
        if (s_axis_tvalid[port] && s_axis_tready[port]) begin
          int beat;
          if (arriving[port] == null) begin
            arriving[port] = new();
            arriving[port].user = s_axis_tuser[port];
            arriving[port].port = port;
            expected[port].push_back(arriving[port]);
          end
          beat = arriving[port].bytes.size() / 8;
          for (int lane = 0; lane < 8; lane++) begin
            if (s_axis_tkeep[port][lane])
              arriving[port].bytes.push_back(s_axis_tdata[port][8*lane+:8]);
          end
          if (beat == 2 || (beat < 2 && s_axis_tlast[port])) begin
            arriving[port].header_cycle = cycle;
            arriving[port].decision_cycle = cycle + 2;
            undecided[port].push_back(arriving[port]);
          end
          if (s_axis_tlast[port]) begin
            arriving[port].last_cycle = cycle;
            arriving[port] = null;
          end
        end
      end

      // Decision of this cycle
      // A RAM counter read set up in the cycle before takes this slot, unless its port lost its
      // previous slot while it had a frame ready. Then the port decides and the next slot is taken.
      begin
        int owner;
        bit ready;
        bit deferred;
        bit taken;
        owner = int'(cycle % NUM_PORTS);
        ready = undecided[owner].size() != 0 && undecided[owner][0].decision_cycle <= cycle;
        deferred = read_setup_before && ready && slot_lost[owner];
        taken = (read_setup_before && !deferred) || deferred_before;
        if (ready && !taken) begin
          last_decision[owner] = cycle;
          decide(undecided[owner].pop_front());
        end
        slot_lost[owner] = ready && taken;
        deferred_before = deferred;
      end
      read_setup_before = psel && !penable && !pwrite && ram_counter_address(paddr);
      if (psel && !penable && !pwrite && counter_address(paddr)) begin
        read_expected = model_counter[counter_stream(paddr)][counter_index(paddr)] -
            events_now[counter_stream(paddr)][counter_index(paddr)];
      end

      apb_write_now = psel && penable && pready && pwrite && !pslverr;
      apb_write_address = paddr & 16'hFFFC;
      apb_write_data = pwdata;

      // Timeout tick
      if (cycle % TICK_CYCLES == TICK_CYCLES - 1) begin
        for (int stream = 0; stream < NUM_STREAMS; stream++) begin
          if (!model_take_any[stream] && model_timeout[stream] != 0 && !passed_now[stream]) begin
            model_timer[stream]--;
            if (model_timer[stream] <= 0) begin
              recovery_reset(stream);
              if (!(apb_write_now && apb_write_address == 16'h0100 + 16'h40 * stream &&
                    (apb_write_data[1:0] != model_function[stream] ||
                     apb_write_data[2] != model_match[stream]))) begin
                count(stream, RESETS, 1);
              end
            end
          end
        end
      end

      // Register writes
      if (apb_write_now) begin
        if (apb_write_address >= 16'h0100 && decided_now[(apb_write_address-16'h0100)/16'h40]) begin
          writes_meeting_decisions++;
        end
        model_write(apb_write_address, apb_write_data);
      end

      // Output beats
      for (int port = 0; port < NUM_PORTS; port++) begin
        check_stall(port);
        if (m_axis_tvalid[port] && m_axis_tready[port]) begin
          if (leaving[port].size() == 0) leaving_user[port] = m_axis_tuser[port];
          else if (m_axis_tuser[port] != leaving_user[port])
            fail($sformatf("tuser changed inside a frame on port %0d", port));
          if (!m_axis_tlast[port] && m_axis_tkeep[port] != 8'hFF)
            fail($sformatf("short beat before tlast on port %0d", port));
          if (m_axis_tlast[port] && !(m_axis_tkeep[port] inside {8'h01, 8'h03, 8'h07, 8'h0F, 8'h1F, 8'h3F, 8'h7F, 8'hFF})) begin
            fail($sformatf("tkeep %h on the last beat of port %0d", m_axis_tkeep[port], port));
          end
          for (int lane = 0; lane < 8; lane++) begin
            if (m_axis_tkeep[port][lane]) leaving[port].push_back(m_axis_tdata[port][8*lane+:8]);
          end
          if (m_axis_tlast[port]) check_frame(port);
        end
      end
      cycle++;
    end
  end

  // A frame that has started leaving keeps tvalid high from two cycles after its input tlast, but
  // for one cycle of a strip
  bit strip_gap_used[NUM_PORTS];
  int late_strip_gaps = 0;  // strip gaps after the bound, one allowed per frame

  task automatic check_stall(int port);
    frame_c frame = null;
    if (leaving[port].size() == 0) begin
      strip_gap_used[port] = 1'b0;
      return;
    end
    if (m_axis_tvalid[port]) return;
    foreach (expected[port][index]) begin
      if (!(expected[port][index].decided && expected[port][index].edit == EDIT_DROP)) begin
        frame = expected[port][index];
        break;
      end
    end
    if (frame == null || frame.last_cycle < 0 || cycle <= frame.last_cycle + STALL_BOUND) return;
    if (frame.edit == EDIT_STRIP && !strip_gap_used[port]) begin
      strip_gap_used[port] = 1'b1;
      late_strip_gaps++;
      return;
    end
    fail($sformatf("port %0d tvalid low %0d cycles after the input tlast of its frame", port,
                   cycle - frame.last_cycle));
  endtask

  task automatic check_frame(int port);
    frame_c frame;
    byte unsigned want[$];
    while (expected[port].size() != 0 && expected[port][0].decided && expected[port][0].edit == EDIT_DROP) begin
      void'(expected[port].pop_front());
      frames_dropped++;
    end
    if (expected[port].size() == 0 || !expected[port][0].decided) begin
      fail($sformatf(
           "port %0d sent a frame of %0d bytes that was not expected", port, leaving[port].size()));
    end else begin
      frame = expected[port].pop_front();
      expected_bytes(frame, want);
      if (want != leaving[port]) begin
        fail($sformatf(
             "port %0d frame of %0d bytes, edit %s: sent %0d bytes, expected %0d",
             port,
             frame.bytes.size(),
             frame.edit.name(),
             leaving[port].size(),
             want.size()
             ));
        for (int index = 0; index < want.size() && index < leaving[port].size(); index++) begin
          if (want[index] != leaving[port][index]) begin
            $display("  first difference at byte %0d: %h against %h", index, leaving[port][index],
                     want[index]);
            break;
          end
        end
      end
      if (leaving_user[port] != frame.user)
        fail($sformatf("port %0d tuser %h, expected %h", port, leaving_user[port], frame.user));
      frames_out[port]++;
    end
    leaving[port].delete();
  endtask

  always @(posedge clk) begin
    if ($test$plusargs("debug") && u_dut.u_decision.decide_valid_q) begin
      $display("dut   cycle %0d port %0d stream %0d seq %0d outcome %b recovered %0d", cycle,
               u_dut.u_decision.decide_port_q, u_dut.u_decision.decide_stream_q,
               u_dut.u_decision.decide_header_q.seq, u_dut.u_decision.outcome,
               u_dut.u_decision.recovery.recovered);
    end
  end

  // SOURCES
  // Each port sends its own queue of frames, one beat at a time, driven at the falling edge.
  frame_c to_send[NUM_PORTS][$];
  int send_offset[NUM_PORTS];

  initial begin
    for (int port = 0; port < NUM_PORTS; port++) send_offset[port] = 0;
  end

  function automatic void drive_port(int port);
    frame_c frame;
    int bytes;
    if (to_send[port].size() == 0 || cycle < 0 || ($urandom_range(99) < source_gap_percent)) begin
      s_axis_tvalid[port] = 1'b0;
      return;
    end
    frame = to_send[port][0];
    bytes = frame.bytes.size() - send_offset[port];
    if (bytes > 8) bytes = 8;
    s_axis_tvalid[port] = 1'b1;
    s_axis_tdata[port]  = {$urandom, $urandom};
    s_axis_tkeep[port]  = 8'hFF >> (8 - bytes);
    for (int lane = 0; lane < bytes; lane++)
    s_axis_tdata[port][8*lane+:8] = frame.bytes[send_offset[port]+lane];
    s_axis_tlast[port] = send_offset[port] + bytes == frame.bytes.size();
    s_axis_tuser[port] = frame.user;
  endfunction

  // The handshake of the rising edge is read at the next falling edge, before the next beat
  logic [NUM_PORTS-1:0] taken_q;

  always @(posedge clk) taken_q <= s_axis_tvalid & s_axis_tready;

  always @(negedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n || cycle < 0) begin
        s_axis_tvalid[port] = 1'b0;
      end else begin
        if (s_axis_tvalid[port] && taken_q[port]) begin
          send_offset[port] += 8;
          if (s_axis_tlast[port]) begin
            void'(to_send[port].pop_front());
            send_offset[port] = 0;
          end
          s_axis_tvalid[port] = 1'b0;
        end
        if (!s_axis_tvalid[port]) drive_port(port);
      end
      m_axis_tready[port] = $urandom_range(99) >= sink_stall_percent;
    end
  end

  function automatic frame_c make_frame(int length, int stream, bit stream_valid, bit with_rtag,
                                        int seq, bit vlan);
    frame_c frame = new();
    int offset = vlan && length >= 14 ? 16 : 12;
    for (int index = 0; index < length; index++) frame.bytes.push_back(8'($urandom));

    // Random bytes must not look like a tag that was not asked for
    for (int index = 12; index + 1 < length && index <= 16; index += 4) begin
      if ({frame.bytes[index], frame.bytes[index+1]} inside {16'hF1C1, 16'h8100, 16'h88A8}) begin
        frame.bytes[index+1] = 8'h55;
      end
    end
    if (offset == 16) begin
      {frame.bytes[12], frame.bytes[13]} = $urandom_range(1) ? 16'h8100 : 16'h88A8;
    end
    if (with_rtag && length >= offset + 6) begin
      frame.bytes[offset]   = 8'hF1;
      frame.bytes[offset+1] = 8'hC1;
      frame.bytes[offset+2] = 8'($urandom);
      frame.bytes[offset+3] = 8'($urandom);
      frame.bytes[offset+4] = 8'(seq >> 8);
      frame.bytes[offset+5] = 8'(seq);
    end
    frame.user = {1'($urandom), stream_valid, STREAM_W'(stream)};
    return frame;
  endfunction

  task automatic send(int port, int length, int stream, int seq = 0, bit with_rtag = 1'b1,
                      bit stream_valid = 1'b1, bit vlan = 1'b0);
    to_send[port].push_back(make_frame(length, stream, stream_valid, with_rtag, seq, vlan));
  endtask

  // APB
  task automatic apb_access(bit write, bit [15:0] address, bit [31:0] data,
                            output bit [31:0] read_data, output bit error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_register(bit [15:0] address, bit [31:0] data);
    bit [31:0] unused;
    bit error;
    apb_access(1'b1, address, data, unused, error);
    if (error) fail($sformatf("write of %h refused", address));
  endtask

  task automatic read_register(bit [15:0] address, output bit [31:0] data);
    bit error;
    apb_access(1'b0, address, '0, data, error);
    if (error) fail($sformatf("read of %h refused", address));
  endtask

  task automatic configure(int stream, int stream_function, bit match = 1'b0, int history = 32,
                           int timeout = 0, bit take_tagless = 1'b0);
    write_register(16'h0100 + 16'h40 * stream, {
                   16'(timeout), 2'b00, 6'(history), 4'd0, take_tagless, match, 2'(stream_function)
                   });
  endtask

  task automatic drain(int quiet_cycles = 200);
    int idle = 0;
    while (idle < quiet_cycles) begin
      int queued = 0;
      @(posedge clk);
      for (int port = 0; port < NUM_PORTS; port++) queued += to_send[port].size();
      if (queued == 0 && m_axis_tvalid == '0) idle++;
      else idle = 0;
    end
  endtask

  // Every counter, GEN_SEQ and RECOVERY of every stream against the model, with no traffic
  task automatic check_registers(string where);
    bit [31:0] value;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      read_register(16'h0104 + 16'h40 * stream, value);
      if (value != 32'(model_gen_seq[stream]))
        fail($sformatf(
             "%s: GEN_SEQ[%0d] %0d, expected %0d", where, stream, value, model_gen_seq[stream]));
      read_register(16'h0108 + 16'h40 * stream, value);
      if (value != {15'd0, model_take_any[stream], model_recovered[stream]}) begin
        fail($sformatf(
             "%s: RECOVERY[%0d] %h, expected %h",
             where,
             stream,
             value,
             {
               15'd0, model_take_any[stream], model_recovered[stream]
             }
             ));
      end
      for (int index = 0; index < 8; index++) begin
        read_register(16'h010C + 16'h40 * stream + 16'(4 * index), value);
        if (value != 32'(model_counter[stream][index])) begin
          fail($sformatf(
               "%s: counter %0d of stream %0d is %0d, expected %0d",
               where,
               index,
               stream,
               value,
               model_counter[stream][index]
               ));
        end
      end
    end
  endtask

  task automatic expect_counter(int stream, int index, longint unsigned value, string why);
    if (model_counter[stream][index] != value) begin
      fail($sformatf(
           "the test's own figure for %s: counter %0d of stream %0d is %0d in the model, expected %0d",
           why,
           index,
           stream,
           model_counter[stream][index],
           value
           ));
    end
  endtask

  task automatic reset_block(int low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (low_cycles) @(negedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      to_send[port].delete();
      send_offset[port] = 0;
    end
    rst_n = 1'b1;
  endtask

  task automatic wait_running();
    while (cycle < 0) @(negedge clk);
  endtask

  // TESTS
  task automatic test_lanes();
    // Port 0 generates on stream 0, port 1 strips on stream 1
    configure(0, 1);
    configure(1, 3);
    configure(2, 0);
    for (int length = 1; length <= 80; length++) begin
      send(0, length, 0, 0, 1'b0);
      send(1, length, 1, length);
    end
    for (int index = 0; index < 6; index++) begin
      int length = index == 0 ? 100 : index == 1 ? 257 : index == 2 ? 513 : index == 3 ? 1500 :
          index == 4 ? 2047 : 2048;
      send(0, length, 0, 0, 1'b0);
      send(1, length, 1, 100 + index);
      send(index % 2, length, 2);
      send(index % 2, length, 1, 0, 1'b1, 1'b0);
    end

    // The same behind a VLAN tag, which needs 14 bytes to be seen
    for (int length = 1; length <= 80; length++) begin
      send(0, length, 0, 0, 1'b0, 1'b1, 1'b1);
      send(1, length, 1, 105 + length, 1'b1, 1'b1, 1'b1);
    end
    for (int index = 0; index < 3; index++) begin
      send(0, 1000 + index, 0, 0, 1'b0, 1'b1, 1'b1);
      send(1, 1000 + index, 1, 186 + index, 1'b1, 1'b1, 1'b1);
    end
    drain();
    check_registers("lanes");
    expect_counter(0, GENERATED, 69 + 6 + 2 + 65 + 3, "frames with room for an R-TAG");
    expect_counter(1, TAGLESS, 17 + 21, "frames too short for an R-TAG");
    expect_counter(1, PASSED, 63 + 6 + 59 + 3, "tagged frames");
  endtask

  task automatic send_sequence(int port, int stream, int seqs[$]);
    foreach (seqs[index]) send(port, 64, stream, seqs[index]);
  endtask

  task automatic test_vector();
    // Spec example, L = 4
    configure(0, 2, 1'b0, 4);
    send_sequence(0, 0, '{10, 12, 13});
    drain();
    expect_counter(0, LOST, 3, "the L = 4 example");
    expect_counter(0, OUT_OF_ORDER, 1, "the L = 4 example");

    // Duplicates, out of order, rogue and lost at L = 32, then a wrap
    configure(1, 3, 1'b0, 32);
    send_sequence(1, 1,
                  '{100, 100, 101, 105, 103, 103, 104, 102, 102, 140, 99, 106, 200, 137, 106});
    drain();
    expect_counter(1, PASSED, 9, "the L = 32 run");
    expect_counter(1, DISCARDED, 4, "the L = 32 run");
    expect_counter(1, ROGUE, 2, "the L = 32 run");
    configure(1, 0);
    configure(1, 3, 1'b0, 32);
    send_sequence(1, 1, '{65534, 65535, 0, 65535, 1, 3, 2, 65533});
    drain();
    expect_counter(1, PASSED, 9 + 7, "the wrap");
    expect_counter(1, DISCARDED, 4 + 1, "the wrap");

    // The shortest history, from writes of 0 and 1 that store 2
    configure(2, 2, 1'b0, 0);
    send_sequence(0, 2, '{7, 7, 8, 6, 7});
    drain();
    expect_counter(2, PASSED, 2, "length 2");
    expect_counter(2, DISCARDED, 2, "length 2");
    expect_counter(2, ROGUE, 1, "length 2");
    configure(2, 0);
    configure(2, 2, 1'b0, 1);
    send_sequence(1, 2, '{9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20});
    drain();
    expect_counter(2, PASSED, 14, "in order at length 2");
    expect_counter(2, LOST, 2, "in order at length 2");

    // A long random run on both ports with length 32, and a write of 40 that stores 32
    configure(3, 2, 1'b0, 40);
    for (int index = 0; index < 300; index++) begin
      send(index % 2, 60 + $urandom_range(40), 3, 500 + index + $urandom_range(12) - 6);
    end
    drain();
    check_registers("vector");

    // A write of the timeout alone between two copies keeps the state, so the second is a duplicate
    configure(0, 0);
    configure(0, 2, 1'b0, 8);
    send(0, 64, 0, 300);
    drain();
    configure(0, 2, 1'b0, 8, 5);
    send(1, 64, 0, 300);
    drain();
    expect_counter(0, DISCARDED, 1, "a timeout write between copies");

    // A shorter history keeps RecovSeqNum and drops the bits beyond it
    send(0, 64, 0, 305);
    drain();
    configure(0, 2, 1'b0, 4, 5);
    send(1, 64, 0, 301);
    send(1, 64, 0, 304);
    drain();
    expect_counter(0, ROGUE, 1, "a number beyond the shorter history");
    expect_counter(0, DISCARDED, 1, "a number beyond the shorter history");
    check_registers("control writes");

    // A longer history marks the numbers the old length refused, so late copies stay duplicates
    configure(3, 0);
    configure(3, 2, 1'b0, 4);
    send_sequence(0, 3, '{97, 98, 99, 100});
    drain();
    begin
      longint unsigned discarded_before = model_counter[3][DISCARDED];
      configure(3, 2, 1'b0, 32);
      send_sequence(1, 3, '{95, 96, 101});
      drain();
      expect_counter(3, DISCARDED, discarded_before + 2, "copies inside a longer history");
    end
    check_registers("longer history");
  endtask

  task automatic test_match();
    configure(0, 2, 1'b1);
    configure(1, 3, 1'b1, 5);
    send_sequence(0, 0, '{5, 5, 6, 6, 8, 7, 7, 65535, 0});
    send_sequence(1, 1, '{1, 2, 2, 2, 3, 9000, 9000});
    drain();
    expect_counter(0, PASSED, 6, "match on stream 0");
    expect_counter(0, DISCARDED, 3, "match on stream 0");
    expect_counter(0, OUT_OF_ORDER, 3, "match on stream 0");
    expect_counter(1, DISCARDED, 3, "match on stream 1");
    check_registers("match");
  endtask

  task automatic test_timeout();
    configure(0, 2, 1'b0, 32, 1);
    configure(1, 2, 1'b0, 32, 2);
    configure(2, 2, 1'b1, 32, 1);
    // A frame every 300 cycles keeps stream 1 alive, stream 0 dies across each tick
    for (int round = 0; round < 12; round++) begin
      send(0, 64, 0, round);
      send(1, 64, 1, round);
      send(round % 2, 64, 2, 2 * round);
      repeat (300 + $urandom_range(700)) @(posedge clk);
    end
    drain(3000);
    check_registers("timeout");

    // A new timeout loads the timer, so a stream that passed with no timeout still times out
    configure(3, 2);
    send(0, 64, 3, 7);
    drain();
    configure(3, 2, 1'b0, 32, 2);
    repeat (2 * TICK_CYCLES + 100) @(posedge clk);
    if (model_counter[3][RESETS] != 1) fail("no reset after a timeout written to a running stream");
    check_registers("timeout written");

    // A pass, a write of the timeout alone and a due timer meet in one tick cycle: the pass wins
    begin
      longint tick_cycle = (cycle / TICK_CYCLES + 2) * TICK_CYCLES - 1;
      longint unsigned resets_before = model_counter[2][RESETS];
      while (cycle < tick_cycle - TICK_CYCLES + 50) @(negedge clk);
      send(0, 64, 2, 40);
      while (cycle != tick_cycle - 5) @(negedge clk);
      #1;
      send(int'(tick_cycle % NUM_PORTS), 24, 2, 41);
      while (cycle != tick_cycle - 3) @(negedge clk);
      #1;
      configure(2, 2, 1'b1, 32, 3);
      drain();
      if (last_pass_cycle[2] != tick_cycle) begin
        fail($sformatf(
             "the pass fell in cycle %0d, not the tick cycle %0d", last_pass_cycle[2], tick_cycle));
      end
      if (last_control_write_cycle[2] != tick_cycle) begin
        fail($sformatf(
             "the write completed in cycle %0d, not the tick cycle %0d",
             last_control_write_cycle[2],
             tick_cycle
             ));
      end
      if (model_counter[2][RESETS] != resets_before) fail("a timeout was taken against a pass");
      check_registers("pass, write and timeout");
    end
    if (model_counter[0][RESETS] == 0) fail("no timeout reset happened on stream 0");
  endtask

  task automatic test_tagless();
    // Tagless frames pass on stream 0 and are discarded on stream 1
    configure(0, 2, 1'b0, 32, 0, 1'b1);
    configure(1, 3);
    configure(2, 1);
    configure(3, 3, 1'b1, 32, 0, 1'b1);
    for (int index = 0; index < 80; index++) begin
      send(index % 2, 1 + $urandom_range(80), $urandom_range(3), index, $urandom_range(1),
           $urandom_range(3) != 0);
    end
    drain();
    check_registers("tagless");
    if (model_counter[0][TAGLESS] == 0 || model_counter[1][TAGLESS] == 0) begin
      fail("no tagless frame on stream 0 or 1");
    end
  endtask

  task automatic test_two_ports();
    // Both ports carry every number of stream 1 with random skew, as after replication
    configure(1, 3);
    configure(0, 2, 1'b0, 8);
    for (int seq = 0; seq < 200; seq++) begin
      send(0, 22 + $urandom_range(100), 1, seq, 1'b1, 1'b1, 1'($urandom));
      send(1, 22 + $urandom_range(100), 1, seq, 1'b1, 1'b1, 1'($urandom));
      if ($urandom_range(7) == 0) send($urandom_range(1), 18 + $urandom_range(30), 0, seq);
    end
    drain();
    check_registers("two ports");
    expect_counter(1, PASSED, 200, "one copy of each number");
    expect_counter(1, DISCARDED, 200, "one duplicate of each number");
  endtask

  task automatic test_reset();
    bit [31:0] value;
    bit error;
    configure(0, 1);
    configure(1, 3);
    for (int index = 0; index < 60; index++) begin
      send(0, 1 + $urandom_range(300), 0, index);
      send(1, 18 + $urandom_range(300), 1, index);
    end
    repeat (400) @(posedge clk);
    reset_block(3);

    // A beat and an APB read set up in cycle 0
    send(0, 70, 0, 0);
    send(1, 70, 1, 3);
    while (!(edges_since_release == 2 && cycle < 0)) @(negedge clk);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'h0000;
    if (cycle != 0) fail($sformatf("APB setup placed in cycle %0d, not 0", cycle));
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    value = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    if (error || value != 32'h4D4C_5702)
      fail($sformatf("ID read in the first cycle gave %h", value));
    drain();
    if (frames_out[0] == 0 || frames_out[1] == 0) fail("nothing sent after reset");
    check_registers("reset");

    // Reset again while frames are leaving with a stalled sink
    sink_stall_percent = 60;
    for (int index = 0; index < 20; index++) send(index % 2, 200, 2);
    repeat (150) @(posedge clk);
    reset_block(5);
    wait_running();
    sink_stall_percent = 0;
    send(0, 64, 2);
    drain();
    check_registers("second reset");
  endtask

  task automatic test_backpressure();
    configure(0, 1);
    configure(1, 3);
    configure(2, 2, 1'b1);
    source_gap_percent = 30;
    sink_stall_percent = 50;
    for (int index = 0; index < 150; index++) begin
      send(index % 2, 1 + $urandom_range(400), index % 3, index / 2, 1'b1, 1'b1, 1'($urandom));
    end
    drain();
    check_registers("backpressure");

    // Paced source and a ready sink must never see tready low for frames of 60 bytes or more
    source_gap_percent = 76;
    sink_stall_percent = 0;
    tready_low_longest = 0;
    for (int index = 0; index < 60; index++)
      send(index % 2, 60 + $urandom_range(200), index % 3, 500 + index / 2);
    drain();
    if (tready_low_longest != 0)
      fail($sformatf("tready low for %0d cycles with a paced source", tready_low_longest));
    check_registers("paced");
  endtask

  task automatic test_registers();
    bit [31:0] value;
    bit error;
    bit [15:0] unmapped[6] = '{16'h0008, 16'h00FC, 16'h012C, 16'h013C, 16'h0200, 16'hFFFC};
    bit [5:0] history_written[5] = '{6'd0, 6'd1, 6'd2, 6'd33, 6'd63};
    bit [5:0] history_read[5] = '{6'd2, 6'd2, 6'd2, 6'd32, 6'd32};
    read_register(16'h0000, value);
    if (value != 32'h4D4C_5702) fail($sformatf("ID %h", value));
    read_register(16'h0004, value);
    if (value != {8'd0, 8'(USER_W), 8'(NUM_STREAMS), 8'(NUM_PORTS)})
      fail($sformatf("BUILD %h", value));
    read_register(16'h0100, value);
    if (value != 32'h0000_2000) fail($sformatf("STREAM_CONTROL reset %h", value));
    read_register(16'h0148, value);
    if (value != 32'h0001_FFFF) fail($sformatf("RECOVERY reset %h", value));
    foreach (history_written[index]) begin
      write_register(16'h0140, {18'd0, history_written[index], 8'd0});
      read_register(16'h0140, value);
      if (value[13:8] != history_read[index]) begin
        fail($sformatf("history length %0d written, %0d read", history_written[index], value[13:8]
             ));
      end
    end
    write_register(16'h0140, 32'hFFFF_FFFF);
    read_register(16'h0140, value);
    if (value != 32'hFFFF_200F) fail($sformatf("STREAM_CONTROL after all ones %h", value));
    foreach (unmapped[index]) begin
      bit [15:0] address = unmapped[index];
      apb_access(1'b0, address, '0, value, error);
      if (!error || value != 0)
        fail($sformatf("read of unmapped %h gave %h, error %0d", address, value, error));
    end
    apb_access(1'b1, 16'h0108, 32'h1234, value, error);
    if (!error) fail("write to RECOVERY not refused");
    apb_access(1'b1, 16'h0000, 32'h1234, value, error);
    if (!error) fail("write to ID not refused");

    // Counter clear and GEN_SEQ write, then a write meeting a decision at the same edge
    configure(0, 1);
    write_register(16'h0104, 32'h0000_FFFE);
    send(0, 40, 0);
    send(0, 40, 0);
    send(0, 40, 0);
    drain();
    check_registers("registers");
    write_register(16'h0128, 0);
    check_registers("after clear");
    for (int round = 0; round < 60; round++) begin
      send(round % 2, 24, 0);
      repeat (round % 20) @(negedge clk);
      write_register(round % 3 == 0 ? 16'h0104 : round % 3 == 1 ? 16'h0128 : 16'h0100,
                     round % 3 == 2 ? 32'h1 : 32'(round * 7));
      drain(40);
    end
    check_registers("writes meeting decisions");
    if (writes_meeting_decisions == 0) fail("no write met a decision of its stream");
    $display("%0d writes met a decision of their stream", writes_meeting_decisions);
  endtask

  // COLLISIONS
  // Each collision of the counter read-modify-write and of the stream state is counted where it
  // happens in the block, and the test fails on one that was never hit.
  typedef enum int {
    HIT_ADJACENT,
    HIT_SECOND_NEXT,
    HIT_CLEAR_MERGED,
    HIT_CLEAR_FLAGGED,
    HIT_READ_TAKES_SLOT,
    HIT_READ_DEFERRED,
    HIT_READ_MEETS_WRITE,
    HIT_CONTROL_MEETS_DECISION,
    HIT_GEN_SEQ_MEETS_DECISION,
    HIT_CONTROL_MEETS_TICK,
    HIT_RESETS_MEET_CLEAR,
    HITS
  } hit_e;

  int hits[HITS];
  int counter_reads_checked = 0;

  always @(posedge clk) begin
    if (rst_n && cycle >= 0) begin
      if (u_dut.u_regs.word_read_q && u_dut.u_regs.counter_write &&
          u_dut.u_regs.counter_write_stream == u_dut.u_regs.word_stream_q) begin
        hits[HIT_ADJACENT]++;
      end else if (u_dut.u_regs.word_read_q && u_dut.u_regs.last_write_q &&
                   u_dut.u_regs.last_write_stream_q == u_dut.u_regs.word_stream_q) begin
        hits[HIT_SECOND_NEXT]++;
      end
      if (u_dut.u_regs.counter_clear) begin
        if (u_dut.u_regs.counter_write &&
            u_dut.u_regs.counter_write_stream == u_dut.u_regs.access_decode.stream) begin
          hits[HIT_CLEAR_MERGED]++;
        end else begin
          hits[HIT_CLEAR_FLAGGED]++;
        end
      end
      if (u_dut.u_regs.regs_counter_read &&
          u_dut.u_decision.port_decision_request[u_dut.u_decision.select_port_q]) begin
        hits[HIT_READ_TAKES_SLOT]++;
      end
      if (u_dut.u_decision.read_deferred) hits[HIT_READ_DEFERRED]++;
      if (psel && penable && !pready && !pwrite && ram_counter_address(paddr) &&
          u_dut.u_regs.last_write_q &&
          u_dut.u_regs.last_write_stream_q == u_dut.u_regs.access_decode.stream) begin
        hits[HIT_READ_MEETS_WRITE]++;
      end
      if (u_dut.u_decision.decide_valid_q &&
          u_dut.u_decision.decide_stream_q == u_dut.u_regs.regs_write_stream) begin
        if (u_dut.u_regs.regs_control_write) hits[HIT_CONTROL_MEETS_DECISION]++;
        if (u_dut.u_regs.regs_gen_seq_write) hits[HIT_GEN_SEQ_MEETS_DECISION]++;
      end
      if (u_dut.u_regs.regs_control_write && u_dut.u_decision.tick) begin
        hits[HIT_CONTROL_MEETS_TICK]++;
      end
      if (u_dut.u_regs.event_resets != '0 && u_dut.u_regs.stream_write &&
          u_dut.u_regs.access_decode.word == 4'd9 &&
          u_dut.u_regs.event_resets[u_dut.u_regs.access_decode.stream]) begin
        hits[HIT_RESETS_MEET_CLEAR]++;
      end
    end
  end

  // A counter read under traffic, against the counter as it stood in its first access cycle
  task automatic read_counter_checked(int stream, int index);
    bit [15:0] address = 16'h010C + 16'(16'h40 * stream) + 16'(4 * index);
    bit [31:0] value;
    read_register(address, value);
    counter_reads_checked++;
    if (value != 32'(read_expected)) begin
      fail($sformatf("counter %0d of stream %0d read %0d under traffic, expected %0d", index, stream,
                     value, read_expected));
    end
  endtask

  // Start a write so that it completes at the end of the given cycle
  task automatic write_completing(longint completion, bit [15:0] address, bit [31:0] data);
    while (cycle < completion - 3) @(negedge clk);
    write_register(address, data);
  endtask

  task automatic test_collisions();
    int seq[NUM_STREAMS];
    longint tick_cycle;

    configure(0, 2, 1'b0, 8);
    configure(1, 1);
    configure(2, 3, 1'b1);
    configure(3, 2, 1'b0, 32, 0, 1'b1);
    foreach (seq[stream]) seq[stream] = 100 * stream;

    // Short frames on both ports, many of them copies of one number, while counters are read,
    // cleared and written
    fork
      begin
        for (int round = 0; round < 400; round++) begin
          int stream = $urandom_range(NUM_STREAMS - 1);
          int length = $urandom_range(18, 30);
          if ($urandom_range(3) != 0) seq[stream]++;
          else seq[stream] += $urandom_range(2, 9) * ($urandom_range(1) ? 1 : -1);
          send(0, length, stream, seq[stream]);
          if ($urandom_range(2) != 0) send(1, length + $urandom_range(4), stream, seq[stream]);
          if ($urandom_range(4) == 0) send(1, 20, stream, seq[stream] - 1, $urandom_range(5) != 0);
          while (to_send[0].size() > 3 || to_send[1].size() > 3) @(negedge clk);
        end
      end
      begin
        for (int access = 0; access < 500; access++) begin
          int stream = $urandom_range(NUM_STREAMS - 1);
          int pick = $urandom_range(19);
          if (pick < 10) begin
            read_counter_checked(stream, $urandom_range(7));
          end else if (pick < 15) begin
            write_register(16'h010C + 16'(16'h40 * stream) + 16'(4 * $urandom_range(7)), $urandom);
          end else if (pick < 17) begin
            write_register(16'h0104 + 16'(16'h40 * stream), $urandom);
          end else begin
            write_register(16'h0100 + 16'(16'h40 * stream), {
                           16'd0, 2'b00, 6'($urandom_range(2, 32)), 4'd0, 1'($urandom),
                           model_match[stream], 2'(model_function[stream])});
          end
          repeat ($urandom_range(3)) @(negedge clk);
        end
      end
    join
    drain();
    check_registers("after the random collisions");

    // Counter reads every NUM_PORTS cycles aim at one port's slots while every port sends, so
    // the port would lose every slot without the deferral
    fork
      begin
        for (int round = 0; round < 60; round++) begin
          seq[0]++;
          for (int port = 0; port < NUM_PORTS; port++) send(port, 40, 0, seq[0]);
          while (to_send[0].size() > 2) @(negedge clk);
        end
      end
      begin
        for (int access = 0; access < 120; access++) begin
          read_counter_checked(access % NUM_STREAMS, access % 8 == RESETS ? PASSED : access % 8);
          repeat (NUM_PORTS - 4) @(negedge clk);
        end
      end
    join
    drain();
    check_registers("after the periodic reads");

    // Timeout ticks: stream 0 times out after one tick, and the tick meets a STREAM_CONTROL write
    // that keeps the state, then a clear of RESETS one cycle later, when the reset is counted.
    for (int round = 0; round < 2; round++) begin
      configure(0, 2, 1'b0, 8, 1);
      seq[0] += 3;
      send(0, 24, 0, seq[0]);
      drain(20);
      tick_cycle = (cycle / TICK_CYCLES) * TICK_CYCLES + TICK_CYCLES - 1;
      if (tick_cycle < cycle + 10) begin
        repeat (20) @(negedge clk);
        seq[0] += 1;
        send(0, 24, 0, seq[0]);
        drain(20);
        tick_cycle += TICK_CYCLES;
      end
      if (round == 0) begin
        write_completing(tick_cycle, 16'h0100, {16'd1, 2'b00, 6'd8, 4'd0, 1'b0, 1'b0, 2'd2});
      end else begin
        write_completing(tick_cycle + 1, 16'h0124, 32'd0);
      end
      drain(20);
    end
    seq[0] += 3;
    send(0, 24, 0, seq[0]);
    drain();
    check_registers("after the timeout collisions");

    for (int hit = 0; hit < HITS; hit++) begin
      $display("collision %s hit %0d times", hit_e'(hit), hits[hit]);
      if (hits[hit] == 0) fail($sformatf("collision %s never hit", hit_e'(hit)));
    end
    $display("%0d counter reads checked under traffic, %0d strip gaps after the stall bound",
             counter_reads_checked, late_strip_gaps);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "frer_lanes";
    s_axis_tvalid = '0;
    m_axis_tready = '1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      tready_low_run[port] = 0;
      frames_out[port] = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_running();
    repeat (3) @(negedge clk);

    case (test_name)
      "frer_lanes": test_lanes();
      "frer_vector": test_vector();
      "frer_match": test_match();
      "frer_timeout": test_timeout();
      "frer_tagless": test_tagless();
      "frer_two_ports": test_two_ports();
      "frer_reset": test_reset();
      "frer_backpressure": test_backpressure();
      "frer_registers": test_registers();
      "frer_collisions": test_collisions();
      default: fail($sformatf("no test named %s", test_name));
    endcase

    for (int port = 0; port < NUM_PORTS; port++) begin
      foreach (expected[port][index]) begin
        if (!expected[port][index].decided || expected[port][index].edit != EDIT_DROP) begin
          fail($sformatf(
               "port %0d still owes a frame of %0d bytes", port, expected[port][index].bytes.size()
               ));
          break;
        end
      end
    end
    if (u_dut.u_frer_checker.failures != 0) fail("checker assertions failed");
    if (u_dut.u_regs.u_apb_access.u_apb_access_checker.failures != 0) begin
      fail("APB access stage assertions failed");
    end
    $display("%0d cycles, frames checked %0d and %0d, frames dropped %0d, longest tready low %0d",
             cycle, frames_out[0], frames_out[1], frames_dropped, tready_low_longest);
    if (failures == 0) $display("RESULT %s PASS", test_name);
    else $display("RESULT %s FAIL %0d errors", test_name, failures);
    $finish;
  end

  initial begin
    #50_000_000;
    $display("RESULT %s FAIL watchdog", test_name);
    $fatal(1, "watchdog");
  end

endmodule
