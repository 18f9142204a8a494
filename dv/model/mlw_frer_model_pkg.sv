package mlw_frer_model_pkg;

  // REGISTER MAP
  localparam int REG_ID = 'h0000;
  localparam int REG_BUILD = 'h0004;
  localparam int REG_STREAM_BASE = 'h0100;
  localparam int REG_STREAM_STRIDE = 'h40;
  localparam int REG_STREAM_CONTROL = 'h00;
  localparam int REG_GEN_SEQ = 'h04;
  localparam int REG_RECOVERY = 'h08;
  localparam int REG_COUNTER_BASE = 'h0C;
  localparam int NUM_COUNTERS = 8;
  localparam int ID_VALUE = 'h4D4C_5702;
  localparam int CONTROL_RESET = 'h0000_2000;

  // R-TAG
  localparam int TAG_OFFSET = 12;
  localparam int TAG_BYTES = 6;
  localparam int TAG_END = TAG_OFFSET + TAG_BYTES;
  localparam byte unsigned TAG_TYPE_HIGH = 8'hF1;
  localparam byte unsigned TAG_TYPE_LOW = 8'hC1;
  localparam int VLAN_BYTES = 4;

  // TIMING
  localparam int TICK_CYCLES = 1024;
  localparam int DECISION_DELAY = 2;  // from the cycle byte 17 is taken to the earliest slot
  localparam int SEQUENCE_RESET = 'hFFFF;

  typedef enum int {
    FUNCTION_PASS,
    FUNCTION_GENERATE,
    FUNCTION_RECOVER,
    FUNCTION_RECOVER_STRIP
  } mlw_frer_function_e;

  typedef enum int {
    COUNT_PASSED,
    COUNT_DISCARDED,
    COUNT_OUT_OF_ORDER,
    COUNT_ROGUE,
    COUNT_LOST,
    COUNT_TAGLESS,
    COUNT_RESETS,
    COUNT_GENERATED
  } mlw_frer_counter_e;

  typedef enum int {
    OUTCOME_UNCHANGED,
    OUTCOME_GENERATED,
    OUTCOME_RECOVERED,
    OUTCOME_STRIPPED,
    OUTCOME_TAGLESS,
    OUTCOME_TAGLESS_DISCARDED,
    OUTCOME_DUPLICATE,
    OUTCOME_ROGUE
  } mlw_frer_outcome_e;

  typedef byte unsigned mlw_bytes_t[$];

  // FRAMES
  class mlw_frer_frame;
    int port;
    int index;  // order on its input port since reset
    mlw_bytes_t data;
    longint unsigned user;  // the whole tuser of the first beat
    bit stream_valid;
    int stream;
    longint trigger_cycle;
    longint decision_cycle;
    longint last_cycle;  // cycle of the input tlast, -1 while arriving
    bit after_discard;  // the frame just ahead of it on its port was discarded

    // Set by the decision
    mlw_frer_outcome_e outcome;
    int sequence_number;

    function string name();
      string text = $sformatf("frame %0d:%0d (%0d bytes, stream %0d", port, index, data.size(), stream);
      if (!stream_valid) text = {text, " not valid"};
      return {text, ")"};
    endfunction

    function bit passes();
      return !(outcome inside {OUTCOME_DUPLICATE, OUTCOME_ROGUE, OUTCOME_TAGLESS_DISCARDED});
    endfunction
  endclass

  // One VLAN tag (TPID 0x8100 or 0x88A8) moves the R-TAG offset from 12 to 16
  function automatic bit has_vlan(const ref mlw_bytes_t data);
    return data.size() >= TAG_OFFSET + 2 && ((data[TAG_OFFSET] == 8'h81 && data[TAG_OFFSET+1] == 8'h00)
        || (data[TAG_OFFSET] == 8'h88 && data[TAG_OFFSET+1] == 8'hA8));
  endfunction

  function automatic int tag_offset(const ref mlw_bytes_t data);
    return has_vlan(data) ? TAG_OFFSET + VLAN_BYTES : TAG_OFFSET;
  endfunction

  function automatic bit carries_tag(const ref mlw_bytes_t data);
    int offset = tag_offset(data);
    return data.size() >= offset + TAG_BYTES && data[offset] == TAG_TYPE_HIGH &&
        data[offset+1] == TAG_TYPE_LOW;
  endfunction

  function automatic int tag_sequence(const ref mlw_bytes_t data);
    int offset = tag_offset(data);
    return (int'(data[offset+4]) << 8) | int'(data[offset+5]);
  endfunction

  // Signed distance on the 16-bit sequence_number circle
  function automatic int sequence_delta(int sequence_number, int reference);
    return int'(16'(sequence_number - reference) ^ 16'h8000) - 32768;
  endfunction

  // The bytes a frame must leave with, once its decision is made and its input is complete
  function automatic mlw_bytes_t edited_bytes(mlw_frer_frame frame);
    mlw_bytes_t result;
    int offset = tag_offset(frame.data);
    case (frame.outcome)
      OUTCOME_GENERATED: begin
        for (int i = 0; i < offset; i++) result.push_back(frame.data[i]);
        result.push_back(TAG_TYPE_HIGH);
        result.push_back(TAG_TYPE_LOW);
        result.push_back(8'h00);
        result.push_back(8'h00);
        result.push_back(8'(frame.sequence_number >> 8));
        result.push_back(8'(frame.sequence_number));
        for (int i = offset; i < frame.data.size(); i++) result.push_back(frame.data[i]);
      end
      OUTCOME_STRIPPED: begin
        for (int i = 0; i < offset; i++) result.push_back(frame.data[i]);
        for (int i = offset + TAG_BYTES; i < frame.data.size(); i++) result.push_back(frame.data[i]);
      end
      OUTCOME_DUPLICATE, OUTCOME_ROGUE, OUTCOME_TAGLESS_DISCARDED: ;
      default: result = frame.data;
    endcase
    return result;
  endfunction

  // A counter event, counted at the end of the cycle after the one that made it
  class mlw_frer_count_event;
    longint cycle;
    int stream;
    mlw_frer_counter_e counter;
    int amount;
  endclass

  // PER-STREAM STATE
  class mlw_frer_stream;
    int function_code;
    bit match_algorithm;
    bit take_tagless;
    int history_length;
    int timeout_ticks;
    int generate_sequence;
    bit take_any;
    int recovery_sequence;
    bit [31:0] history;
    int timer;
    longint reload_cycle;
    longint unsigned counters[NUM_COUNTERS];

    function void recovery_reset();
      take_any = 1'b1;
      history = '0;
      recovery_sequence = SEQUENCE_RESET;
      timer = 0;
      reload_cycle = -1;
    endfunction

    function int control_value();
      return function_code | (int'(match_algorithm) << 2) | (int'(take_tagless) << 3) |
          (history_length << 8) | (timeout_ticks << 16);
    endfunction

    function bit restarts(int value);
      return (value & 'h3) != function_code || value[2] != match_algorithm;
    endfunction

    // A write that changes the function or the algorithm restarts recovery. Any other write refits
    // the history to the new length and keeps the rest. Both load the timer.
    function void write_control(int value);
      int length = (value >> 8) & 'h3F;
      int old_length = history_length;
      bit restart = restarts(value);
      function_code = value & 'h3;
      match_algorithm = value[2];
      take_tagless = value[3];
      history_length = (length < 2) ? 2 : (length > 32) ? 32 : length;
      timeout_ticks = (value >> 16) & 'hFFFF;
      if (restart) begin
        recovery_reset();
      end else begin
        for (int i = 0; i < 32; i++) begin
          if (i >= history_length) history[i] = 1'b0;
          else if (i >= old_length && !take_any) history[i] = 1'b1;
        end
      end
      timer = timeout_ticks;
    endfunction

    function void reset_all();
      function_code = -1;
      write_control(CONTROL_RESET);
      generate_sequence = 0;
      foreach (counters[i]) counters[i] = 0;
    endfunction
  endclass

  // MODEL
  // The harness calls, for every cycle c after reset and in this order: clear() for counter writes
  // completing in c, commit(c), decide() for the frames decided in c, tick(c), then write() for the
  // other register writes completing in c. A read sees the state before its first access cycle.
  class mlw_frer_model;
    int num_ports;
    int num_streams;
    int user_width;
    mlw_frer_stream streams[];
    longint last_decision[];
    mlw_frer_count_event events[$];
    bit control_written[int];  // streams with a STREAM_CONTROL write completing this cycle
    bit sequence_written[int];  // streams with a GEN_SEQ write completing this cycle
    longint cleared[int];  // cycle of the last clear, by stream and counter

    // Totals since the start of the test, for figures and the test's own checks
    int outcomes[mlw_frer_outcome_e];
    int timeouts_taken;
    int timeouts_cancelled;
    longint lost_total;
    int covered[string];

    function new(int ports, int stream_count, int user_bits);
      num_ports = ports;
      num_streams = stream_count;
      user_width = user_bits;
      streams = new[stream_count];
      last_decision = new[ports];
      foreach (streams[s]) streams[s] = new();
      reset_all();
    endfunction

    function void reset_all();
      foreach (streams[s]) streams[s].reset_all();
      foreach (last_decision[p]) last_decision[p] = -1;
      events.delete();
      control_written.delete();
      sequence_written.delete();
      cleared.delete();
    endfunction

    function void hit(string name);
      covered[name]++;
    endfunction

    function int hits(string name);
      return covered.exists(name) ? covered[name] : 0;
    endfunction

    // DECISION SLOTS
    // The first cycle of the port at or after t + 2 that follows the port's previous decision
    function longint next_slot(int port, longint trigger_cycle, longint previous);
      longint earliest = trigger_cycle + DECISION_DELAY;
      if (earliest <= previous) earliest = previous + 1;
      return earliest + longint'((port - int'(earliest % num_ports) + num_ports) % num_ports);
    endfunction

    function longint predict_slot(int port, longint trigger_cycle);
      return next_slot(port, trigger_cycle, last_decision[port]);
    endfunction

    function longint decision_slot(int port, longint trigger_cycle);
      last_decision[port] = predict_slot(port, trigger_cycle);
      return last_decision[port];
    endfunction

    // COUNTERS
    function void count(int s, mlw_frer_counter_e counter, longint cycle, int amount = 1);
      mlw_frer_count_event e;
      if (amount == 0) return;
      e = new();
      e.cycle = cycle + 1;
      e.stream = s;
      e.counter = counter;
      e.amount = amount;
      events.push_back(e);
    endfunction

    function void commit(longint cycle);
      while (events.size() != 0 && events[0].cycle <= cycle) begin
        mlw_frer_count_event e = events.pop_front();
        int key = e.stream * NUM_COUNTERS + int'(e.counter);
        longint unsigned total = streams[e.stream].counters[e.counter] + longint'(e.amount);
        streams[e.stream].counters[e.counter] = (total > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : total;
        if (cleared.exists(key) && cleared[key] == cycle) hit("clear_meets_event");
      end
    endfunction

    function void pass_timer(int s, longint cycle);
      streams[s].timer = streams[s].timeout_ticks;
      streams[s].reload_cycle = cycle;
    endfunction

    // RECOVERY
    function bit vector_recovery(int s, int sequence_number, longint cycle,
                                 ref mlw_frer_outcome_e outcome);
      mlw_frer_stream stream = streams[s];
      int delta = sequence_delta(sequence_number, stream.recovery_sequence);
      int length = stream.history_length;
      int lost = 0;
      if (stream.take_any) begin
        stream.take_any = 1'b0;
        stream.recovery_sequence = sequence_number;
        stream.history = 32'd1;
        count(s, COUNT_PASSED, cycle);
        hit("take_any");
        return 1'b1;
      end
      if ((sequence_number < stream.recovery_sequence) == (delta > 0) && delta != 0) hit("wrap");
      if (length == 2) hit("history_two");
      if (delta >= length || -delta >= length) begin
        hit((delta > 0) ? "rogue_ahead" : "rogue_behind");
        count(s, COUNT_ROGUE, cycle);
        outcome = OUTCOME_ROGUE;
        return 1'b0;
      end
      if (delta <= 0) begin
        if (stream.history[-delta]) begin
          hit("duplicate_vector");
          count(s, COUNT_DISCARDED, cycle);
          outcome = OUTCOME_DUPLICATE;
          return 1'b0;
        end
        stream.history[-delta] = 1'b1;
        hit("late_pass");
        count(s, COUNT_PASSED, cycle);
        count(s, COUNT_OUT_OF_ORDER, cycle);
        return 1'b1;
      end

      // Zero bits shifted past the history length are lost numbers
      for (int i = length - delta; i < length; i++) if (!stream.history[i]) lost++;
      stream.history = stream.history << delta;
      if (length < 32) stream.history &= (32'd1 << length) - 1;
      stream.history[0] = 1'b1;
      stream.recovery_sequence = sequence_number;
      lost_total += lost;
      if (lost != 0) hit("lost");
      if (delta != 1) hit("jump");
      count(s, COUNT_LOST, cycle, lost);
      count(s, COUNT_PASSED, cycle);
      if (delta != 1) count(s, COUNT_OUT_OF_ORDER, cycle);
      return 1'b1;
    endfunction

    function bit match_recovery(int s, int sequence_number, longint cycle,
                                ref mlw_frer_outcome_e outcome);
      mlw_frer_stream stream = streams[s];
      int delta = sequence_delta(sequence_number, stream.recovery_sequence);
      if (!stream.take_any && delta == 0) begin
        hit("duplicate_match");
        count(s, COUNT_DISCARDED, cycle);
        outcome = OUTCOME_DUPLICATE;
        return 1'b0;
      end
      if (!stream.take_any && delta != 1) begin
        hit("match_out_of_order");
        count(s, COUNT_OUT_OF_ORDER, cycle);
      end
      stream.take_any = 1'b0;
      stream.recovery_sequence = sequence_number;
      count(s, COUNT_PASSED, cycle);
      return 1'b1;
    endfunction

    // One decision, in the frame's decision cycle. The frame holds at least its first 18 bytes, or
    // all of them when it is shorter.
    function void decide(mlw_frer_frame frame);
      mlw_frer_stream stream;
      longint cycle = frame.decision_cycle;
      int s = frame.stream;
      frame.outcome = OUTCOME_UNCHANGED;
      frame.sequence_number = -1;
      if (!frame.stream_valid) hit("stream_not_valid");
      if (frame.stream_valid) begin
        stream = streams[s];
        if (cycle % TICK_CYCLES == TICK_CYCLES - 1 && !stream.take_any && stream.timer == 1) begin
          hit("decision_in_timeout_tick");
        end
        if (control_written.exists(s)) hit("control_write_meets_decision");
        if (sequence_written.exists(s)) hit("sequence_write_meets_decision");
        case (stream.function_code)
          FUNCTION_PASS: hit("pass_function");
          FUNCTION_GENERATE: begin
            if (frame.data.size() < tag_offset(frame.data)) hit("generate_short");
            if (frame.data.size() >= tag_offset(frame.data)) begin
              if (has_vlan(frame.data)) hit("vlan_generated");
              if (stream.generate_sequence == 'hFFFF) hit("generate_wrap");
              frame.sequence_number = stream.generate_sequence;
              frame.outcome = OUTCOME_GENERATED;
              stream.generate_sequence = (stream.generate_sequence + 1) & 'hFFFF;
              count(s, COUNT_GENERATED, cycle);
            end
          end
          FUNCTION_RECOVER, FUNCTION_RECOVER_STRIP: begin
            if (!carries_tag(frame.data)) begin
              int offset = tag_offset(frame.data);
              if (frame.data.size() < offset + TAG_BYTES && frame.data.size() >= offset + 2 &&
                  frame.data[offset] == TAG_TYPE_HIGH && frame.data[offset+1] == TAG_TYPE_LOW) begin
                hit("tagless_short_with_type");
              end
              frame.outcome = stream.take_tagless ? OUTCOME_TAGLESS : OUTCOME_TAGLESS_DISCARDED;
              hit(stream.take_tagless ? "tagless_taken" : "tagless_discarded");
              count(s, COUNT_TAGLESS, cycle);
            end else begin
              bit pass;
              frame.sequence_number = tag_sequence(frame.data);
              frame.outcome = OUTCOME_RECOVERED;
              if (has_vlan(frame.data)) hit("vlan_recovered");
              if (stream.match_algorithm) pass = match_recovery(s, frame.sequence_number, cycle, frame.outcome);
              else pass = vector_recovery(s, frame.sequence_number, cycle, frame.outcome);
              if (pass) begin
                pass_timer(s, cycle);
                if (stream.function_code == FUNCTION_RECOVER_STRIP) frame.outcome = OUTCOME_STRIPPED;
              end
            end
          end
          default: ;
        endcase
      end
      outcomes[frame.outcome]++;
    endfunction

    // RESET TIMEOUT
    // Tick cycles are those numbered 1,023 modulo 1,024. A frame passing in the tick cycle itself
    // reloads the timer in place of the count.
    function void tick(longint cycle);
      if (cycle % TICK_CYCLES != TICK_CYCLES - 1) return;
      foreach (streams[s]) begin
        mlw_frer_stream stream = streams[s];
        if (stream.take_any || stream.timeout_ticks == 0 || stream.reload_cycle == cycle) continue;
        if (stream.timer > 0) stream.timer--;
        if (stream.timer != 0) continue;
        stream.recovery_reset();
        if (control_written.exists(s)) begin
          timeouts_cancelled++;
          hit("timeout_meets_control_write");
        end else begin
          count(s, COUNT_RESETS, cycle);
          timeouts_taken++;
          hit("timeout");
        end
      end
    endfunction

    // REGISTERS
    function bit stream_register(int addr, output int s, output int offset);
      s = (addr - REG_STREAM_BASE) / REG_STREAM_STRIDE;
      offset = (addr - REG_STREAM_BASE) % REG_STREAM_STRIDE;
      return addr >= REG_STREAM_BASE && s < num_streams &&
          offset <= REG_COUNTER_BASE + 4 * (NUM_COUNTERS - 1);
    endfunction

    function int build_value();
      return (user_width << 16) | (num_streams << 8) | num_ports;
    endfunction

    function int read(int addr, output bit error);
      int s;
      int offset;
      addr &= 'hFFFC;
      error = 1'b0;
      if (addr == REG_ID) return ID_VALUE;
      if (addr == REG_BUILD) return build_value();
      if (!stream_register(addr, s, offset)) begin
        error = 1'b1;
        return 0;
      end
      case (offset)
        REG_STREAM_CONTROL: return streams[s].control_value();
        REG_GEN_SEQ: return streams[s].generate_sequence;
        REG_RECOVERY:
        return streams[s].recovery_sequence | (int'(streams[s].take_any) << 16);
        default: return int'(streams[s].counters[(offset-REG_COUNTER_BASE)/4]);
      endcase
    endfunction

    function bit is_counter(int addr);
      int s;
      int offset;
      return stream_register(addr & 'hFFFC, s, offset) && offset >= REG_COUNTER_BASE;
    endfunction

    // A read of a counter other than RESETS takes the decision slot after its setup cycle
    function bit takes_slot(int addr);
      int s;
      int offset;
      return is_counter(addr) && stream_register(addr & 'hFFFC, s, offset) &&
          offset != REG_COUNTER_BASE + 4 * int'(COUNT_RESETS);
    endfunction

    function bit is_control(int addr);
      int s;
      int offset;
      return stream_register(addr & 'hFFFC, s, offset) && offset == REG_STREAM_CONTROL;
    endfunction

    function int stream_of(int addr);
      return ((addr & 'hFFFC) - REG_STREAM_BASE) / REG_STREAM_STRIDE;
    endfunction

    // Returns the PSLVERR the write must see. An erroring write changes nothing.
    function bit write(int addr, int data, longint cycle = -1);
      int s;
      int offset;
      addr &= 'hFFFC;
      if (!stream_register(addr, s, offset)) return 1'b1;
      case (offset)
        REG_STREAM_CONTROL: begin
          if (!streams[s].restarts(data) && !streams[s].take_any &&
              ((data >> 8) & 'h3F) != streams[s].history_length)
            hit("control_write_refits_history");
          streams[s].write_control(data);
        end
        REG_GEN_SEQ: streams[s].generate_sequence = data & 'hFFFF;
        REG_RECOVERY: return 1'b1;
        default: begin
          streams[s].counters[(offset-REG_COUNTER_BASE)/4] = 0;
          cleared[s*NUM_COUNTERS+(offset-REG_COUNTER_BASE)/4] = cycle;
        end
      endcase
      return 1'b0;
    endfunction

    function string register_name(int addr);
      int s;
      int offset;
      string names[NUM_COUNTERS] = '{
          "PASSED",
          "DISCARDED",
          "OUT_OF_ORDER",
          "ROGUE",
          "LOST",
          "TAGLESS",
          "RESETS",
          "GENERATED"
      };
      addr &= 'hFFFC;
      if (addr == REG_ID) return "ID";
      if (addr == REG_BUILD) return "BUILD";
      if (!stream_register(addr, s, offset)) return $sformatf("unmapped %04h", addr);
      case (offset)
        REG_STREAM_CONTROL: return $sformatf("STREAM_CONTROL[%0d]", s);
        REG_GEN_SEQ: return $sformatf("GEN_SEQ[%0d]", s);
        REG_RECOVERY: return $sformatf("RECOVERY[%0d]", s);
        default: return $sformatf("%s[%0d]", names[(offset-REG_COUNTER_BASE)/4], s);
      endcase
    endfunction
  endclass

endpackage
