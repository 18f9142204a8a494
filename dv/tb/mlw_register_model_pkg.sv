package mlw_register_model_pkg;

  localparam longint unsigned COUNT_MAX = 64'hFFFF_FFFF;
  localparam int PORT_KINDS = 5;
  localparam int QUANTUM_MIN = 2048;

  typedef enum int {
    MAP_ID,
    MAP_BUILD,
    MAP_CONTROL,
    MAP_FREE_CELLS,
    MAP_FREE_ENTRIES,
    MAP_HELD_CELLS,
    MAP_HELD_ENTRIES,
    MAP_MAX_QUEUE,
    MAP_CLASS_LIMIT,
    MAP_QUANTUM,
    MAP_RESERVE,
    MAP_DROP_COUNT,
    MAP_PUSHOUT_COUNT,
    MAP_WATERMARK,
    MAP_RX_FRAMES,
    MAP_TX_FRAMES,
    MAP_ERROR_DEST,
    MAP_ERROR_LENGTH,
    MAP_ERROR_KEEP
  } register_e;

  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_RWC
  } access_e;

  typedef struct {
    register_e name;
    int index;  // class, queue or port
    int offset;
  } location_t;

  typedef struct {
    int free_cells;
    int free_entries;
    int held_cells;
    int held_entries;
    int max_queue;
    int max_key;
  } status_t;

  // verilator lint_off DECLFILENAME
  // The model's helper classes live in its package.

  // STATISTIC HISTORY
  // Event cycles since the last clear. A read with setup in cycle S counts the events of the
  // cycles before S, and a clear in cycle C keeps the events of cycle C and later.
  class statistic_history;
    longint unsigned base_value;
    longint events[$];

    function new(longint cycle);
      restart(cycle, 0);
    endfunction

    function void restart(longint cycle, longint unsigned value);
      base_value = value;
      while (events.size() > 0 && events[0] < cycle) void'(events.pop_front());
    endfunction

    function void add(longint cycle);
      events.push_back(cycle);
    endfunction

    function longint unsigned value_before(longint cycle);
      int later = 0;
      longint unsigned total;
      for (int i = events.size() - 1; i >= 0 && events[i] >= cycle; i--) later++;
      total = base_value + longint'(events.size()) - longint'(later);
      return (total > COUNT_MAX) ? COUNT_MAX : total;
    endfunction
  endclass

  // INPUT HISTORY
  // A value that holds from the cycle of its change until the next change.
  class value_history;
    longint change_cycle[$];
    int change_value[$];

    function new();
      change_cycle.push_back(-1);
      change_value.push_back(0);
    endfunction

    function void set(longint cycle, int value);
      if (change_cycle[$] == cycle) begin
        change_value[$] = value;
      end else begin
        change_cycle.push_back(cycle);
        change_value.push_back(value);
      end
    endfunction

    function int value_at(longint cycle);
      for (int i = change_cycle.size() - 1; i >= 0; i--) begin
        if (change_cycle[i] <= cycle) return change_value[i];
      end
      return 0;
    endfunction

    function int maximum(longint first, longint last);
      int result = value_at(first);
      foreach (change_cycle[i]) begin
        if (change_cycle[i] > first && change_cycle[i] <= last && change_value[i] > result) begin
          result = change_value[i];
        end
      end
      return result;
    endfunction
  endclass

  class mlw_csr_model;
    int num_ports;
    int num_classes;
    int num_cells;
    int num_queues;
    bit exact_victim;

    location_t locations[$];
    location_t map[int];

    bit pushout_enable;
    int class_limit[];
    int quantum[];
    int reserve[];

    statistic_history drop[];
    statistic_history pushout[];
    statistic_history port_statistic[];  // port * PORT_KINDS + kind
    value_history length[];
    longint watermark_base[];
    value_history status[6];

    function new(int ports, int classes, int cells, bit exact);
      num_ports = ports;
      num_classes = classes;
      num_cells = cells;
      num_queues = ports * classes;
      exact_victim = exact;
      class_limit = new[num_classes];
      quantum = new[num_classes];
      reserve = new[num_queues];
      drop = new[num_queues];
      pushout = new[num_queues];
      watermark_base = new[num_queues];
      length = new[num_queues];
      port_statistic = new[num_ports * PORT_KINDS];
      foreach (length[q]) length[q] = new();
      foreach (status[i]) status[i] = new();
      build_map();
      reset(0);
    endfunction

    // MAP
    function void add_location(register_e name, int index, int offset);
      location_t location;
      location = '{name: name, index: index, offset: offset};
      locations.push_back(location);
      map[offset] = location;
    endfunction

    function void build_map();
      add_location(MAP_ID, 0, 'h0000);
      add_location(MAP_BUILD, 0, 'h0004);
      add_location(MAP_CONTROL, 0, 'h0008);
      add_location(MAP_FREE_CELLS, 0, 'h0010);
      add_location(MAP_FREE_ENTRIES, 0, 'h0014);
      add_location(MAP_HELD_CELLS, 0, 'h0018);
      add_location(MAP_HELD_ENTRIES, 0, 'h001C);
      add_location(MAP_MAX_QUEUE, 0, 'h0020);
      for (int c = 0; c < num_classes; c++) add_location(MAP_CLASS_LIMIT, c, 'h0040 + 4 * c);
      for (int c = 0; c < num_classes; c++) add_location(MAP_QUANTUM, c, 'h0080 + 4 * c);
      for (int q = 0; q < num_queues; q++) add_location(MAP_RESERVE, q, 'h0400 + 4 * q);
      for (int q = 0; q < num_queues; q++) add_location(MAP_DROP_COUNT, q, 'h0800 + 4 * q);
      for (int q = 0; q < num_queues; q++) add_location(MAP_PUSHOUT_COUNT, q, 'h0C00 + 4 * q);
      for (int q = 0; q < num_queues; q++) add_location(MAP_WATERMARK, q, 'h1000 + 4 * q);
      for (int p = 0; p < num_ports; p++) begin
        add_location(MAP_RX_FRAMES, p, 'h2000 + 32 * p);
        add_location(MAP_TX_FRAMES, p, 'h2004 + 32 * p);
        add_location(MAP_ERROR_DEST, p, 'h2008 + 32 * p);
        add_location(MAP_ERROR_LENGTH, p, 'h200C + 32 * p);
        add_location(MAP_ERROR_KEEP, p, 'h2010 + 32 * p);
      end
    endfunction

    function bit decode(int address, output location_t location);
      int word = address & 'hFFFC;
      if (!map.exists(word)) return 0;
      location = map[word];
      return 1;
    endfunction

    function access_e access (register_e name);
      case (name)
        MAP_ID, MAP_BUILD, MAP_FREE_CELLS, MAP_FREE_ENTRIES, MAP_HELD_CELLS, MAP_HELD_ENTRIES,
            MAP_MAX_QUEUE:
        return ACCESS_RO;
        MAP_CONTROL, MAP_CLASS_LIMIT, MAP_QUANTUM, MAP_RESERVE: return ACCESS_RW;
        default: return ACCESS_RWC;
      endcase
    endfunction

    // RESET VALUES
    function int protected_reserve();
      return num_cells / (8 * num_ports);
    endfunction

    function int reserve_reset(int queue_index);
      return (queue_index % num_classes == num_classes - 1) ? protected_reserve() : 0;
    endfunction

    function int unsigned build_value();
      return (int'(exact_victim) << 31) | (num_cells << 16) | (num_classes << 8) | num_ports;
    endfunction

    // Status of a block fresh out of reset
    function status_t fresh_status();
      int held = 0;
      for (int q = 0; q < num_queues; q++) held += reserve_reset(q);
      return
      '{
          free_cells: num_cells,
          free_entries: num_cells,
          held_cells: held,
          held_entries: held,
          max_queue: 0,
          max_key: 0
      }
      ;
    endfunction

    function int unsigned reset_value(location_t location);
      status_t fresh = fresh_status();
      case (location.name)
        MAP_ID: return 32'h4D4C_5701;
        MAP_BUILD: return build_value();
        MAP_CONTROL: return 1;
        MAP_FREE_CELLS: return fresh.free_cells;
        MAP_FREE_ENTRIES: return fresh.free_entries;
        MAP_HELD_CELLS: return fresh.held_cells;
        MAP_HELD_ENTRIES: return fresh.held_entries;
        MAP_MAX_QUEUE: return 0;
        MAP_CLASS_LIMIT: return num_cells;
        MAP_QUANTUM: return QUANTUM_MIN;
        MAP_RESERVE: return reserve_reset(location.index);
        default: return 0;
      endcase
    endfunction

    // The first cycle with reset released is cycle first_cycle.
    function void reset(longint first_cycle);
      pushout_enable = 1;
      foreach (class_limit[c]) class_limit[c] = num_cells;
      foreach (quantum[c]) quantum[c] = QUANTUM_MIN;
      foreach (reserve[q]) reserve[q] = reserve_reset(q);
      foreach (drop[q]) begin
        if (drop[q] == null) drop[q] = new(first_cycle);
        else drop[q].restart(first_cycle, 0);
        if (pushout[q] == null) pushout[q] = new(first_cycle);
        else pushout[q].restart(first_cycle, 0);
        watermark_base[q] = first_cycle;
      end
      foreach (port_statistic[i]) begin
        if (port_statistic[i] == null) port_statistic[i] = new(first_cycle);
        else port_statistic[i].restart(first_cycle, 0);
      end
    endfunction

    // EVENTS AND INPUTS
    function void drop_event(int queue_index, longint cycle);
      drop[queue_index].add(cycle);
    endfunction

    function void pushout_event(int queue_index, longint cycle);
      pushout[queue_index].add(cycle);
    endfunction

    function void port_event(int port, int kind, longint cycle);
      port_statistic[port*PORT_KINDS+kind].add(cycle);
    endfunction

    function void length_change(int queue_index, int value, longint cycle);
      length[queue_index].set(cycle, value);
    endfunction

    function void status_change(status_t value, longint cycle);
      status[0].set(cycle, value.free_cells);
      status[1].set(cycle, value.free_entries);
      status[2].set(cycle, value.held_cells);
      status[3].set(cycle, value.held_entries);
      status[4].set(cycle, value.max_queue);
      status[5].set(cycle, value.max_key);
    endfunction

    function statistic_history counter(location_t location);
      case (location.name)
        MAP_DROP_COUNT: return drop[location.index];
        MAP_PUSHOUT_COUNT: return pushout[location.index];
        MAP_RX_FRAMES: return port_statistic[location.index*PORT_KINDS+0];
        MAP_TX_FRAMES: return port_statistic[location.index*PORT_KINDS+1];
        MAP_ERROR_DEST: return port_statistic[location.index*PORT_KINDS+2];
        MAP_ERROR_LENGTH: return port_statistic[location.index*PORT_KINDS+3];
        MAP_ERROR_KEEP: return port_statistic[location.index*PORT_KINDS+4];
        default: return null;
      endcase
    endfunction

    // ACCESSES
    function void read(int address, longint setup_cycle, output int unsigned data,
                       output bit error);
      location_t location;
      data  = 0;
      error = !decode(address, location);
      if (error) return;
      case (location.name)
        MAP_ID, MAP_BUILD: data = reset_value(location);
        MAP_CONTROL: data = 32'(pushout_enable);
        MAP_FREE_CELLS: data = status[0].value_at(setup_cycle) & 'h1FFF;
        MAP_FREE_ENTRIES: data = status[1].value_at(setup_cycle) & 'h1FFF;
        MAP_HELD_CELLS: data = status[2].value_at(setup_cycle) & 'h1FFF;
        MAP_HELD_ENTRIES: data = status[3].value_at(setup_cycle) & 'h1FFF;
        MAP_MAX_QUEUE: begin
          data = ((status[5].value_at(setup_cycle) & 'h1FFF) << 16) |
              (status[4].value_at(setup_cycle) & 'h7F);
        end
        MAP_CLASS_LIMIT: data = class_limit[location.index];
        MAP_QUANTUM: data = quantum[location.index];
        MAP_RESERVE: data = reserve[location.index];
        MAP_WATERMARK: begin
          data = length[location.index].maximum(watermark_base[location.index], setup_cycle);
        end
        default: data = int'(counter(location).value_before(setup_cycle));
      endcase
    endfunction

    // complete_cycle is the second access cycle, whose closing edge completes the write.
    function void write(int address, int unsigned data, longint complete_cycle, output bit error);
      location_t location;
      error = !decode(address, location);
      if (error) return;
      error = access (location.name) == ACCESS_RO;
      if (error) return;
      case (location.name)
        MAP_CONTROL: pushout_enable = data[0];
        MAP_CLASS_LIMIT: class_limit[location.index] = data & 'h1FFF;
        MAP_QUANTUM: begin
          quantum[location.index] = ((data & 'hFFFF) < QUANTUM_MIN) ? QUANTUM_MIN : data & 'hFFFF;
        end
        MAP_RESERVE: reserve[location.index] = data & 'h1FFF;
        MAP_WATERMARK: watermark_base[location.index] = complete_cycle;
        default: counter(location).restart(complete_cycle, 0);
      endcase
    endfunction

    // A counter loaded behind the bus counts on from the loaded value
    function void deposit(location_t location, longint cycle, longint unsigned value);
      counter(location).restart(cycle, value);
    endfunction

    function string location_name(location_t location);
      string name = location.name.name();
      return name.substr(4, name.len() - 1);
    endfunction
  endclass

endpackage
