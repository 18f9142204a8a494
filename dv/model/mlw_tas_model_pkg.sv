package mlw_tas_model_pkg;

  // REGISTER MAP
  localparam int TAS_REG_ID = 'h0000;
  localparam int TAS_REG_BUILD = 'h0004;
  localparam int TAS_REG_CONTROL = 'h0008;
  localparam int TAS_REG_FRAME_PREEMPTION = 'h000C;
  localparam int TAS_REG_HOLD_ADVANCE = 'h0010;
  localparam int TAS_REG_RELEASE_ADVANCE = 'h0014;
  localparam int TAS_REG_CONFIG_CHANGE = 'h0018;
  localparam int TAS_REG_STATUS = 'h001C;
  localparam int TAS_REG_ADMIN_BASE_TIME = 'h0020;
  localparam int TAS_REG_ADMIN_CYCLE_TIME = 'h0028;
  localparam int TAS_REG_ADMIN_LIST_LENGTH = 'h002C;
  localparam int TAS_REG_OPER_BASE_TIME = 'h0030;
  localparam int TAS_REG_OPER_CYCLE_TIME = 'h0038;
  localparam int TAS_REG_OPER_LIST_LENGTH = 'h003C;
  localparam int TAS_REG_CONFIG_CHANGE_TIME = 'h0040;
  localparam int TAS_REG_ADMIN_LIST = 'h0400;
  localparam int TAS_REG_OPER_LIST = 'h0800;
  localparam int TAS_REG_CLASS_BASE = 'h1000;
  localparam int TAS_REG_CLASS_STRIDE = 16;
  localparam int TAS_REG_TX_FRAMES = 'h0;
  localparam int TAS_REG_GUARD_BAND_WAITS = 'h4;
  localparam int TAS_REG_LENGTH_MISMATCH = 'h8;
  localparam int TAS_COUNTERS = 3;

  // CONSTANTS
  localparam int TAS_MAX_CLASSES = 8;
  localparam int WIRE_MIN_BYTES = 60;
  localparam int WIRE_EXTRA_BYTES = 24;  // FCS, preamble and start, interframe gap
  localparam longint TIME_NEVER = 64'sh3FFF_FFFF_FFFF_FFFF;
  localparam int TAS_ID_VALUE = 'h4D4C_5401;
  localparam int STEP_DELAY = 3;  // a step on T(k) decides the ports from cycle k+3
  localparam int ENTRY_STEPS = 3;  // an entry runs for at least this many steps
  localparam int CHANGE_STEPS = 67;  // from the CONFIG_CHANGE write to the step that knows X
  localparam longint OPEN_UNLIMITED = 131_071;  // an open time this long admits every frame
  localparam longint CYCLE_EIGHTHS = 125;  // one clock cycle in eighths of a nanosecond
  localparam longint REALIGN_LEAD = 1_024;  // a realignment aims at the cycle of T(s) plus this
  localparam longint COUNTER_MAX = 64'hFFFF_FFFF;

  typedef enum int {
    OP_SET_GATE_STATES = 0,
    OP_SET_AND_HOLD = 1,
    OP_SET_AND_RELEASE = 2
  } tas_operation_e;

  typedef struct {
    tas_operation_e operation;
    int unsigned gates;
    longint interval;
  } tas_entry_t;

  function automatic longint wire_time_ns(int length);
    return longint'(((length < WIRE_MIN_BYTES) ? WIRE_MIN_BYTES : length) + WIRE_EXTRA_BYTES) * 8;
  endfunction

  // First B + j x C at or after t, or B when that is still ahead
  function automatic longint cycle_start_after(longint base, longint cycle_time, longint t);
    longint r;
    if (base >= t) return base;
    r = (t - base) % cycle_time;
    return (r == 0) ? t : t + (cycle_time - r);
  endfunction

  // Last B + j x C at or before t, for any whole j
  function automatic longint cycle_start_before(longint base, longint cycle_time, longint t);
    longint r = (t - base) % cycle_time;
    if (r < 0) r += cycle_time;
    return t - r;
  endfunction

  // What one step leaves for the cycles that it decides
  typedef struct {
    bit valid;  // an oper list after the step
    int index;
    int unsigned gates;
    longint open_time[TAS_MAX_CLASSES];  // until the class's gate next closes, counted across entries
    bit blackout;  // a change waits for its change time
    bit hold;
    bit next_hold;  // the next event is known and is a Set-And-Hold-MAC
    bit over;  // the running entry has already ended
    bit realigning;  // a realignment waits for the engine or computes
    longint entry_left;  // to the end of the running entry
    longint cycle_left;  // to the end of the running cycle
    longint change_left;  // to a known change time
    longint step_time;  // T(k)
    longint cycle_start;
  } tas_step_t;

  // Where each entry of a list runs in its cycle, and the open time that follows it per class
  class mlw_tas_list_times;
    int last;  // the entry that ends at the cycle end
    longint duration[];
    longint open_after[];  // from the end of entry i until the gate of class c closes, at i x 8 + c
    int unsigned open_always;  // classes open in every entry that runs

    function new(tas_entry_t list[], int length, longint cycle_time, int classes);
      longint start = 0;
      duration = new[list.size()];
      open_after = new[TAS_MAX_CLASSES * list.size()];
      last = length - 1;
      for (int i = 0; i < length; i++) begin
        longint finish = start + list[i].interval;
        if (i == length - 1 || finish >= cycle_time) begin
          duration[i] = cycle_time - start;
          last = i;
          break;
        end
        duration[i] = finish - start;
        start = finish;
      end
      open_always = (1 << classes) - 1;
      for (int i = 0; i <= last; i++) open_always &= list[i].gates;
      for (int i = 0; i <= last; i++) begin
        for (int c = 0; c < classes; c++) begin
          longint sum = 0;
          int j = following(i);
          if (open_always[c]) begin
            open_after[TAS_MAX_CLASSES*i+c] = TIME_NEVER;
            continue;
          end
          while (list[j].gates[c]) begin
            sum += duration[j];
            j = following(j);
          end
          open_after[TAS_MAX_CLASSES*i+c] = sum;
        end
      end
    endfunction

    function int following(int i);
      return (i == last) ? 0 : i + 1;
    endfunction

    // From the start of entry 0 until the gate of class c closes
    function longint open_from_start(tas_entry_t list[], int c);
      if (open_always[c]) return TIME_NEVER;
      if (!list[0].gates[c]) return 0;
      return duration[0] + open_after[c];
    endfunction
  endclass

  // THE REFERENCE MODEL
  class mlw_tas_model;
    int num_classes;
    int list_depth;
    int unsigned class_mask;

    // Registers
    bit gate_enable;
    bit preemption_enable;
    int unsigned frame_preemption;
    longint hold_advance;
    longint release_advance;
    longint admin_base_time;
    longint admin_cycle_time;
    int admin_length;
    tas_entry_t admin_list[];
    longint oper_base_time;
    longint oper_cycle_time;
    int oper_length;
    tas_entry_t oper_list[];

    // List change
    bit change_pending;
    bit change_waiting;  // for the engine
    bit change_known;
    longint change_known_step;
    longint change_time;
    longint change_time_visible;  // cycle from which CONFIG_CHANGE_TIME reads change_time
    mlw_tas_list_times admin_times;

    // Running schedule
    bit oper_valid;
    int index;
    longint entry_start;
    longint entry_end;
    longint cycle_start;
    longint cycle_end;
    longint start_step;
    mlw_tas_list_times oper_times;
    bit hold;

    // Realignment and the shared remainder engine
    bit realign_waiting;
    bit realign_computing;
    longint realign_step;
    longint realign_start;
    longint engine_free_step;  // first step in which the engine can be taken
    longint change_request_step;
    longint realign_request_step;

    // Wire time owed per link, in eighths of a nanosecond
    longint busy[2];

    // Step results by cycle, the reset state before the first step
    tas_step_t steps[longint];
    longint now;

    // Counters since reset or clear, by register offset / 4 and class
    longint counts[TAS_COUNTERS][TAS_MAX_CLASSES];
    longint event_cycle[TAS_COUNTERS][TAS_MAX_CLASSES];  // cycle of the latest event
    longint cycle_events[TAS_COUNTERS][TAS_MAX_CLASSES];  // events in that cycle

    // Figures
    longint switches;
    longint realignments;
    longint change_engine_waits;  // changes that found the engine taken
    longint realign_engine_waits;

    function new(int classes, int depth);
      num_classes = classes;
      list_depth = depth;
      class_mask = (1 << classes) - 1;
      admin_list = new[depth];
      oper_list = new[depth];
      reset();
    endfunction

    function void reset();
      gate_enable = 1'b0;
      preemption_enable = 1'b0;
      frame_preemption = 0;
      hold_advance = 0;
      release_advance = 0;
      admin_base_time = 0;
      admin_cycle_time = 0;
      admin_length = 0;
      oper_base_time = 0;
      oper_cycle_time = 0;
      oper_length = 0;
      foreach (admin_list[i]) admin_list[i] = '{OP_SET_GATE_STATES, 0, 0};
      foreach (oper_list[i]) oper_list[i] = '{OP_SET_GATE_STATES, 0, 0};
      change_pending = 1'b0;
      change_waiting = 1'b0;
      change_known = 1'b0;
      change_time = 0;
      change_time_visible = 0;
      oper_valid = 1'b0;
      realign_waiting = 1'b0;
      realign_computing = 1'b0;
      engine_free_step = 0;
      hold = 1'b0;
      busy = '{0, 0};
      steps.delete();
      for (int i = 0; i < TAS_COUNTERS; i++) begin
        for (int c = 0; c < TAS_MAX_CLASSES; c++) begin
          counts[i][c] = 0;
          event_cycle[i][c] = -1;
          cycle_events[i][c] = 0;
        end
      end
    endfunction

    function tas_step_t reset_step();
      tas_step_t result;
      result.valid = 1'b0;
      result.index = 0;
      result.gates = class_mask;
      foreach (result.open_time[c]) result.open_time[c] = TIME_NEVER;
      result.blackout = 1'b0;
      result.hold = 1'b0;
      result.next_hold = 1'b0;
      result.over = 1'b0;
      result.realigning = 1'b0;
      result.entry_left = TIME_NEVER;
      result.cycle_left = TIME_NEVER;
      result.change_left = TIME_NEVER;
      result.step_time = 0;
      result.cycle_start = 0;
      return result;
    endfunction

    // The step whose results decide cycle n
    function tas_step_t deciding(longint n);
      if (steps.exists(n - STEP_DELAY)) return steps[n-STEP_DELAY];
      return reset_step();
    endfunction

    // REGISTER WRITES
    function bit admin_address(int addr);
      if (addr >= TAS_REG_ADMIN_BASE_TIME && addr <= TAS_REG_ADMIN_LIST_LENGTH) return 1'b1;
      return addr >= TAS_REG_ADMIN_LIST && addr < TAS_REG_ADMIN_LIST + 8 * list_depth;
    endfunction

    // Registers that software can write, where a refusal follows from the state
    function bit writable(int addr);
      if (addr >= TAS_REG_CONTROL && addr <= TAS_REG_CONFIG_CHANGE) return 1'b1;
      if (admin_address(addr)) return 1'b1;
      return addr >= TAS_REG_CLASS_BASE && addr < TAS_REG_CLASS_BASE + TAS_REG_CLASS_STRIDE * num_classes
          && (addr % TAS_REG_CLASS_STRIDE) < 12;
    endfunction

    // Whether the block must refuse this write
    function bit write_refused(int addr, int unsigned data);
      if (change_pending && admin_address(addr)) return 1'b1;
      if (addr == TAS_REG_CONFIG_CHANGE && data[0]) begin
        return !gate_enable || change_pending || admin_length == 0 || admin_cycle_time == 0;
      end
      return 1'b0;
    endfunction

    // HOLD_ADVANCE and RELEASE_ADVANCE writes reach the step before the cycle that completes them,
    // so they must be given to the model ahead of that step
    function bit early_write(int addr);
      return addr == TAS_REG_HOLD_ADVANCE || addr == TAS_REG_RELEASE_ADVANCE;
    endfunction

    // A write that completes in cycle w, with t0 the time of that cycle
    function void write_register(int addr, int unsigned data, longint w, longint t0);
      int entry;
      if (addr == TAS_REG_CONTROL) begin
        gate_enable = data[0];
        preemption_enable = data[1];
        if (!gate_enable) begin
          oper_valid = 1'b0;
          change_pending = 1'b0;
          change_waiting = 1'b0;
          realign_waiting = 1'b0;
          realign_computing = 1'b0;
          engine_free_step = 0;
          hold = 1'b0;
        end
      end else if (addr == TAS_REG_FRAME_PREEMPTION) begin
        frame_preemption = data & class_mask;
      end else if (addr == TAS_REG_HOLD_ADVANCE) begin
        hold_advance = longint'(data);
      end else if (addr == TAS_REG_RELEASE_ADVANCE) begin
        release_advance = longint'(data);
      end else if (addr == TAS_REG_CONFIG_CHANGE && data[0]) begin
        // The step on T(w) gives the change the engine, or leaves it waiting
        change_pending = 1'b1;
        change_waiting = 1'b1;
        change_request_step = w;
        change_known = 1'b0;
        change_time_visible = TIME_NEVER;
        admin_times = new(admin_list, admin_length, admin_cycle_time, num_classes);
      end else if (addr == TAS_REG_ADMIN_BASE_TIME) begin
        admin_base_time[31:0] = data;
      end else if (addr == TAS_REG_ADMIN_BASE_TIME + 4) begin
        admin_base_time[63:32] = data;
      end else if (addr == TAS_REG_ADMIN_CYCLE_TIME) begin
        admin_cycle_time = longint'(data);
      end else if (addr == TAS_REG_ADMIN_LIST_LENGTH) begin
        admin_length = (longint'(data) > list_depth) ? list_depth : int'(data);
      end else if (addr >= TAS_REG_ADMIN_LIST && addr < TAS_REG_ADMIN_LIST + 8 * list_depth) begin
        entry = (addr - TAS_REG_ADMIN_LIST) / 8;
        if (addr[2]) begin
          admin_list[entry].interval = longint'(data);
        end else begin
          admin_list[entry].gates = data[7:0] & class_mask;
          admin_list[entry].operation = tas_operation_e'(data[9:8] == 3 ? 0 : data[9:8]);
        end
      end else if (counter_address(addr)) begin
        clear_counter(addr, w);
      end
    endfunction

    // COUNTERS
    function bit counter_address(int addr);
      return addr >= TAS_REG_CLASS_BASE &&
          addr < TAS_REG_CLASS_BASE + TAS_REG_CLASS_STRIDE * num_classes &&
          (addr - TAS_REG_CLASS_BASE) % TAS_REG_CLASS_STRIDE < 4 * TAS_COUNTERS;
    endfunction

    function longint counter(int offset, int c);
      return counts[offset/4][c];
    endfunction

    // The value a read shows, taken before the events of its setup cycle are counted
    function longint counter_read(int addr);
      int c = (addr - TAS_REG_CLASS_BASE) / TAS_REG_CLASS_STRIDE;
      return counter((addr - TAS_REG_CLASS_BASE) % TAS_REG_CLASS_STRIDE, c);
    endfunction

    function void count_event(int offset, int c, longint n);
      int i = offset / 4;
      if (event_cycle[i][c] != n) cycle_events[i][c] = 0;
      event_cycle[i][c] = n;
      cycle_events[i][c]++;
      if (counts[i][c] < COUNTER_MAX) counts[i][c]++;
    endfunction

    // A clear that completes in cycle w keeps the events of w, whether they were counted before
    // or after the write in that cycle
    function void clear_counter(int addr, longint w);
      int c = (addr - TAS_REG_CLASS_BASE) / TAS_REG_CLASS_STRIDE;
      int i = (addr - TAS_REG_CLASS_BASE) % TAS_REG_CLASS_STRIDE / 4;
      counts[i][c] = (event_cycle[i][c] == w) ? cycle_events[i][c] : 0;
    endfunction

    // SCHEDULE STEPS
    function longint end_of(int i, longint start);
      longint finish = start + oper_list[i].interval;
      if (i == oper_length - 1 || finish >= cycle_end) return cycle_end;
      return finish;
    endfunction

    function int next_index();
      return (index == oper_length - 1 || entry_end == cycle_end) ? 0 : index + 1;
    endfunction

    function void start_cycle(longint start, longint k);
      index = 0;
      cycle_start = start;
      cycle_end = start + oper_cycle_time;
      entry_start = start;
      entry_end = end_of(0, start);
      start_step = k;
    endfunction

    function bit realigning();
      return realign_waiting || realign_computing;
    endfunction

    // The change asks first, so a realignment that asks in the same step waits
    function void serve_engine(longint k, longint t);
      if (change_waiting && k >= engine_free_step) begin
        if (k > change_request_step) change_engine_waits++;
        change_waiting = 1'b0;
        change_time = cycle_start_after(admin_base_time, admin_cycle_time, t);
        change_known_step = k + CHANGE_STEPS;
        change_time_visible = k + CHANGE_STEPS + 1;
        engine_free_step = k + CHANGE_STEPS;
      end
      if (realign_waiting && k >= engine_free_step) begin
        if (k > realign_request_step) realign_engine_waits++;
        realign_waiting = 1'b0;
        realign_computing = 1'b1;
        realign_step = k + CHANGE_STEPS;
        realign_start = cycle_start_before(oper_base_time, oper_cycle_time, t + REALIGN_LEAD);
        engine_free_step = k + CHANGE_STEPS;
        realignments++;
      end
    endfunction

    // Time from T(k) until the gate of class c closes, while it is open
    function longint open_time(int c, longint t);
      longint running = TIME_NEVER;
      longint open;
      if (oper_valid && !oper_times.open_always[c]) begin
        running = entry_end - t + oper_times.open_after[TAS_MAX_CLASSES*index+c];
      end
      open = running;
      if (change_pending && change_known && change_time - t <= running) begin
        longint after = admin_times.open_from_start(admin_list, c);
        open = (after == TIME_NEVER) ? TIME_NEVER : change_time - t + after;
      end
      if (open < 0) return 0;
      if (open >= OPEN_UNLIMITED) return TIME_NEVER;
      return open;
    endfunction

    // The step on T(k), after the register writes that completed in cycle k and the early writes
    // that complete in cycle k + 1
    function void step(longint k, longint t);
      tas_step_t result;
      bit switched = 1'b0;
      bit next_known;
      tas_operation_e next_operation;
      longint next_time;
      now = t;
      if (change_pending && !change_waiting && !change_known && k >= change_known_step) begin
        change_known = 1'b1;
      end

      // Switch, advance, realignment or realignment done, at most one
      if (change_pending && change_known && t >= change_time) begin
        oper_base_time = admin_base_time;
        oper_cycle_time = admin_cycle_time;
        oper_length = admin_length;
        foreach (admin_list[i]) oper_list[i] = admin_list[i];
        oper_times = admin_times;
        oper_valid = 1'b1;
        change_pending = 1'b0;
        if (realign_computing) engine_free_step = k;
        realign_waiting = 1'b0;
        realign_computing = 1'b0;
        start_cycle(change_time, k);
        switched = 1'b1;
        switches++;
      end else if (oper_valid && realign_computing && k >= realign_step) begin
        realign_computing = 1'b0;
        start_cycle(realign_start, k);
      end else if (oper_valid && !realigning() && t >= entry_end && k - start_step >= ENTRY_STEPS)
          begin
        if (next_index() != 0) begin
          index++;
          entry_start = entry_end;
          entry_end = end_of(index, entry_start);
          start_step = k;
        end else if (t >= entry_end + oper_cycle_time) begin
          realign_waiting = 1'b1;
          realign_request_step = k;
        end else begin
          start_cycle(entry_end, k);
        end
      end else if (oper_valid && !realigning() && t < entry_start) begin
        realign_waiting = 1'b1;
        realign_request_step = k;
      end
      serve_engine(k, t);

      // The next event: the new list at a known X first, else the next entry once it is known
      if (change_pending && change_known && (!oper_valid || change_time <= entry_end)) begin
        next_known = 1'b1;
        next_operation = admin_list[0].operation;
        next_time = change_time;
      end else begin
        next_known = oper_valid && k - start_step >= ENTRY_STEPS;
        next_operation = oper_list[next_index()].operation;
        next_time = entry_end;
      end

      // Hold and release
      if (!oper_valid) begin
        hold = 1'b0;
      end else if (switched) begin
        hold = oper_list[0].operation == OP_SET_AND_HOLD;
      end else if (next_known && next_operation == OP_SET_AND_HOLD &&
                   next_time - t <= hold_advance) begin
        hold = 1'b1;
      end else if (next_known && next_operation == OP_SET_AND_RELEASE &&
                   next_time - t <= release_advance) begin
        hold = 1'b0;
      end else if (oper_list[index].operation == OP_SET_AND_HOLD) begin
        hold = 1'b1;
      end else if (oper_list[index].operation == OP_SET_AND_RELEASE) begin
        hold = 1'b0;
      end

      // What the step leaves for cycle k + 3
      result = reset_step();
      result.blackout = change_pending && !change_known;
      result.next_hold = next_known && next_operation == OP_SET_AND_HOLD;
      result.realigning = realigning();
      result.step_time = t;
      result.cycle_start = cycle_start;
      for (int c = 0; c < num_classes; c++) result.open_time[c] = open_time(c, t);
      if (change_pending && change_known) result.change_left = change_time - t;
      if (oper_valid) begin
        result.valid = 1'b1;
        result.index = index;
        result.over = t >= entry_end;
        result.entry_left = entry_end - t;
        result.cycle_left = cycle_end - t;
        result.gates = (t < entry_end && !realigning()) ? oper_list[index].gates : 0;
        result.hold = hold;
      end
      steps[k] = result;
      if (steps.exists(k - 16)) steps.delete(k - 16);
    endfunction

    // LINK BUSY TIME
    // Starts of cycle n add their wire time after the cycle's decisions. Without preemption the
    // two MACs share one link, so a start counts on both.
    function longint busy_ns(int m);
      return (busy[m] + 7) / 8;
    endfunction

    function void end_cycle(int express_length, int preemptable_length);
      longint added[2];
      added[0] = (express_length >= 0) ? 8 * wire_time_ns(express_length) : 0;
      added[1] = (preemptable_length >= 0) ? 8 * wire_time_ns(preemptable_length) : 0;
      for (int m = 0; m < 2; m++) begin
        busy[m] = (busy[m] > CYCLE_EIGHTHS) ? busy[m] - CYCLE_EIGHTHS : 0;
        busy[m] += preemption_enable ? added[m] : added[0] + added[1];
      end
    endfunction

    // SELECTION IN CYCLE N
    function bit preemptable(int c);
      return frame_preemption[c];
    endfunction

    function bit hold_output(longint n);
      tas_step_t s = deciding(n);
      return s.valid && s.hold && preemption_enable;
    endfunction

    function bit guard_band_admits(int c, int length, longint n);
      tas_step_t s = deciding(n);
      int m = preemptable(c) ? 1 : 0;
      if (preemptable(c) && preemption_enable && s.next_hold) return 1'b1;
      if (s.open_time[c] >= OPEN_UNLIMITED) return 1'b1;
      return wire_time_ns(length) + busy_ns(m) <= s.open_time[c];
    endfunction

    function bit gate_open(int c, longint n);
      return deciding(n).gates[c];
    endfunction

    // Whether class c, offered and with no frame in progress, may start in cycle n
    function bit eligible(int c, int length, longint n);
      tas_step_t s = deciding(n);
      if (!s.gates[c] || s.blackout) return 1'b0;
      if (!guard_band_admits(c, length, n)) return 1'b0;
      if (preemptable(c) && hold_output(n)) return 1'b0;
      return 1'b1;
    endfunction

    function int status_word(longint n);
      tas_step_t s = steps.exists(n) ? steps[n] : reset_step();
      return int'(s.valid) | (s.index << 8) | (int'(hold_output(n)) << 16);
    endfunction
  endclass

endpackage
