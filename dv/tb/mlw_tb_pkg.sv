package mlw_tb_pkg;

  import mlw_ref_model_pkg::*;

  localparam int FRAME_MAX_BYTES = 2048;
  localparam int FRAME_CELL_BYTES = 64;
  localparam int WIRE_OVERHEAD_BYTES = 20;  // preamble and inter-frame gap
  localparam int EGRESS_GAP_LIMIT = 43;  // covered by eight beats of FIFO, preamble and gap
  localparam int HEADER_MARKER = 'hA5;

  typedef enum int {
    ERR_NONE,
    ERR_DEST,
    ERR_LENGTH,
    ERR_KEEP
  } mlw_error_e;

  typedef enum int {
    SINK_MAC,
    SINK_MAC_DEEP,
    SINK_PLAIN
  } mlw_sink_mode_e;

  typedef enum int {
    DEST_PERMUTATION,
    DEST_RANDOM_UNICAST,
    DEST_RANDOM_MULTICAST
  } mlw_dest_mode_e;

  typedef class mlw_scoreboard;

  // FAILURE REPORTING
  string test_name = "unnamed";
  bit test_failed;

  function automatic void fail(string reason);
    if (test_failed) return;
    test_failed = 1'b1;
    $display("RESULT %s FAIL %s", test_name, reason);
    $fatal(1, "%s failed", test_name);
  endfunction

  function automatic void figure(string name, string value);
    $display("FIGURE [make test TEST=%s] %s: %s", test_name, name, value);
  endfunction

  // RANDOM NUMBERS
  class mlw_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
      void'(next32());
    endfunction

    function int unsigned next32();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return int'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction

    function int range(int low, int high);
      return low + int'(next32() % (high - low + 1));
    endfunction

    function bit chance(int percent);
      return (next32() % 100) < percent;
    endfunction
  endclass

  // FRAMES
  class mlw_frame;
    int port;
    int seq;
    longint key;
    int class_id;
    int dest;
    int length;
    int gap_bytes;
    int keep_fault_beat = -1;
    logic [7:0] keep_fault_value;
    mlw_error_e intended_error;
    mlw_error_e error;
    bit received;
    longint last_cycle;
    int epoch;
    int delivered;
    int missing;
  endclass

  class mlw_frame_list;
    mlw_frame items[$];
  endclass

  function automatic longint frame_key(int port, int seq);
    return (longint'(port) << 32) | longint'(unsigned'(seq));
  endfunction

  function automatic string frame_name(mlw_frame f);
    return $sformatf(
        "frame %0d:%0d (class %0d, dest %0h, %0d bytes)",
        f.port,
        f.seq,
        f.class_id,
        f.dest,
        f.length
    );
  endfunction

  // PROTECTED-CLASS WINDOW
  // E for a protected frame whose last ingress beat came in cycle t, from the first beats and
  // tlasts of the port's earlier frames (a start below zero marks an unused entry). A port chooses
  // its next frame at the tlast of the one it sends, so each frame that starts within gap cycles of
  // a tlast that came by t + append_bound was chosen by then and counts as already in transmission.
  function automatic longint protected_window_end(longint t, longint append_bound, longint gap,
                                                  longint starts[$], longint ends[$]);
    longint e = t;
    bit idle = 1'b1;
    int next;
    foreach (starts[i]) begin
      if (starts[i] >= 0 && starts[i] <= t && t <= ends[i]) begin
        e = ends[i];
        idle = 1'b0;
      end
    end
    do begin
      next = -1;
      foreach (starts[i]) begin
        if (starts[i] > e || (idle && starts[i] >= t)) begin
          if (next < 0 || starts[i] < starts[next]) next = i;
        end
      end
      if (next < 0 || e > t + append_bound || starts[next] > e + gap) break;
      e = ends[next];
      idle = 1'b0;
    end while (1);
    return e;
  endfunction

  function automatic int beat_count(int length);
    return (length + 7) / 8;
  endfunction

  function automatic int cell_count(int length);
    return (length + FRAME_CELL_BYTES - 1) / FRAME_CELL_BYTES;
  endfunction

  // Byte i of a frame: a header of port, marker, length and sequence number, then a pattern
  // that depends on all three, so that a byte from another frame or offset shows.
  function automatic logic [7:0] payload_byte(int port, int seq, int length, int index);
    int unsigned mix;
    case (index)
      0: return port[7:0];
      1: return HEADER_MARKER[7:0];
      2: return length[7:0];
      3: return length[15:8];
      4: return seq[7:0];
      5: return seq[15:8];
      6: return seq[23:16];
      7: return seq[31:24];
      default: ;
    endcase
    mix = unsigned'(seq) * 32'h9E37_79B1 ^ unsigned'(port) << 24 ^ unsigned'(index) * 32'h0000_9E3D;
    mix ^= mix >> 15;
    mix *= 32'h2C1B_3C6D;
    mix ^= mix >> 12;
    return mix[7:0];
  endfunction

  function automatic logic [63:0] beat_data(int port, int seq, int length, int beat);
    logic [63:0] data;
    for (int i = 0; i < 8; i++) data[8*i+:8] = payload_byte(port, seq, length, 8 * beat + i);
    return data;
  endfunction

  function automatic logic [7:0] beat_keep(int length, int beat);
    int bytes = length - 8 * beat;
    if (bytes >= 8) return 8'hFF;
    return 8'((1 << bytes) - 1);
  endfunction

  function automatic bit keep_well_formed(logic [7:0] keep, logic last);
    if (!last) return keep == 8'hFF;
    return keep != 0 && (keep & (keep + 8'd1)) == 0;
  endfunction

  // SETUP
  class mlw_tb_config;
    mlw_sink_mode_e sink_mode[];
    int backpressure_percent[];
    int plain_ready_percent = 60;
    int deep_sink_beats = 256;
    int mac_sink_beats = 8;
    int receive_fifo_beats = 16;
    bit pause_random;
    int pause_on_mean = 200;
    int pause_off_mean = 600;
    bit check_egress_gap;
    bit expect_no_loss;
    int max_ingress_stall = 2048;

    function new(int ports);
      sink_mode = new[ports];
      backpressure_percent = new[ports];
      foreach (sink_mode[p]) sink_mode[p] = SINK_MAC;
    endfunction
  endclass

  mlw_tb_config setup;

  // TRAFFIC
  class mlw_traffic;
    int num_ports;
    int num_classes;
    bit running;
    bit paced = 1'b1;
    int min_length = 64;
    int max_length = 2000;
    int load_percent = 100;
    int protected_percent = -1;  // uniform classes when negative
    int lowest_class = 0;
    int highest_class;
    mlw_dest_mode_e dest_mode = DEST_PERMUTATION;
    int permutation[];
    int next_seq[];
    mlw_random rng[];
    mlw_frame_list directed[];
    mlw_scoreboard scoreboard;

    function new(int ports, int classes, int seed, mlw_scoreboard sb);
      num_ports = ports;
      num_classes = classes;
      highest_class = classes - 1;
      scoreboard = sb;
      permutation = new[ports];
      next_seq = new[ports];
      rng = new[ports + 1];
      directed = new[ports];
      foreach (rng[p]) rng[p] = new(longint'(seed) * 1000 + longint'(p));
      foreach (directed[p]) directed[p] = new();
      shuffle();
    endfunction

    // Destinations form a derangement, so no output gets two inputs
    function void shuffle();
      foreach (permutation[p]) permutation[p] = p;
      for (int p = num_ports - 1; p > 0; p--) begin
        int j = rng[num_ports].range(0, p);
        int t = permutation[p];
        permutation[p] = permutation[j];
        permutation[j] = t;
      end
    endfunction

    function mlw_frame make_frame(int port, int length, int class_id, int dest);
      mlw_frame f = new();
      f.port = port;
      f.seq = next_seq[port]++;
      f.key = frame_key(port, f.seq);
      f.length = length;
      f.class_id = class_id;
      f.dest = dest;
      f.intended_error = ERR_NONE;
      return f;
    endfunction

    function void add_directed(mlw_frame f);
      directed[f.port].items.push_back(f);
    endfunction

    function int pick_class(int port);
      if (protected_percent >= 0) begin
        if (rng[port].chance(protected_percent)) return num_classes - 1;
        return rng[port].range(
            lowest_class, (highest_class < num_classes - 1) ? highest_class : num_classes - 2
        );
      end
      return rng[port].range(lowest_class, highest_class);
    endfunction

    function int pick_dest(int port);
      case (dest_mode)
        DEST_PERMUTATION: return 1 << permutation[port];
        DEST_RANDOM_UNICAST: return 1 << rng[port].range(0, num_ports - 1);
        default: begin
          int dest = 0;
          while (dest == 0) dest = rng[port].range(1, (1 << num_ports) - 1);
          return dest;
        end
      endcase
    endfunction

    function mlw_frame next_frame(int port);
      mlw_frame f;
      if (directed[port].items.size() != 0) f = directed[port].items.pop_front();
      else if (running) begin
        f = make_frame(port, rng[port].range(min_length, max_length), pick_class(port),
                       pick_dest(port));
      end
      if (f == null) return null;
      if (load_percent < 100) begin
        f.gap_bytes = (f.length + WIRE_OVERHEAD_BYTES) * (100 - load_percent) / load_percent;
      end
      scoreboard.add_frame(f);
      return f;
    endfunction
  endclass

  // SCOREBOARD
  class mlw_statistic;
    longint count;
    longint sum;
    longint minimum;
    longint maximum;

    function void add(longint value);
      if (count == 0 || value < minimum) minimum = value;
      if (count == 0 || value > maximum) maximum = value;
      count++;
      sum += value;
    endfunction

    function string text();
      if (count == 0) return "no samples";
      return $sformatf(
          "min %0d, mean %.1f, max %0d cycles over %0d samples",
          minimum,
          real'(sum) / real'(count),
          maximum,
          count
      );
    endfunction
  endclass

  class mlw_scoreboard;
    int num_ports;
    int num_classes;
    int num_queues;
    int order_margin;
    mlw_frame frames[longint];
    mlw_model_event events[$];
    int epoch;

    // COUNTS SINCE RESET
    int rx_frames[];
    int tx_frames[];
    int error_dest[];
    int error_length[];
    int error_keep[];
    int missing[];
    int outstanding;
    mlw_frame_list waiting[];

    // ORDER
    int last_seq[];
    longint newest_cycle[];
    mlw_frame newest_frame[];

    // FIGURES
    longint cells_in;
    longint cells_out;
    longint bytes_out;
    longint frames_out;
    longint window_start;
    longint last_egress;
    longint last_tlast[];
    bit queued_at_tlast[];
    bit sending[];
    mlw_statistic gap;
    mlw_statistic latency;
    mlw_statistic idle_latency;
    int errored_total;
    int long_gaps;
    int total_missing;

    function new(int ports, int classes);
      num_ports = ports;
      num_classes = classes;
      num_queues = ports * classes;
      order_margin = 4 * ports + 32;
      rx_frames = new[ports];
      tx_frames = new[ports];
      error_dest = new[ports];
      error_length = new[ports];
      error_keep = new[ports];
      waiting = new[ports];
      last_tlast = new[ports];
      queued_at_tlast = new[ports];
      sending = new[ports];
      missing = new[num_queues];
      last_seq = new[num_queues * ports];
      newest_cycle = new[num_queues];
      newest_frame = new[num_queues];
      foreach (waiting[p]) waiting[p] = new();
      gap = new();
      latency = new();
      idle_latency = new();
      clear_epoch();
    endfunction

    function void clear_epoch();
      foreach (rx_frames[p]) begin
        rx_frames[p] = 0;
        tx_frames[p] = 0;
        error_dest[p] = 0;
        error_length[p] = 0;
        error_keep[p] = 0;
        waiting[p].items.delete();
        queued_at_tlast[p] = 0;
        sending[p] = 0;
      end
      foreach (missing[q]) begin
        missing[q] = 0;
        newest_cycle[q] = -1;
        newest_frame[q] = null;
      end
      foreach (last_seq[i]) last_seq[i] = -1;
      outstanding = 0;
    endfunction

    function void reset_epoch(longint cycle);
      mlw_model_event e = new();
      epoch++;
      clear_epoch();
      e.kind  = EV_RESET;
      e.cycle = cycle;
      events.push_back(e);
    endfunction

    function void add_frame(mlw_frame f);
      frames[f.key] = f;
    endfunction

    function mlw_frame lookup(longint key);
      return frames.exists(key) ? frames[key] : null;
    endfunction

    function int queue_of(int port, int class_id);
      return port * num_classes + class_id;
    endfunction

    // INGRESS
    function void ingress_cell(mlw_frame f, int cell_number, bit last, bit error, longint cycle);
      mlw_model_event e = new();
      e.kind = EV_INGRESS_CELL;
      e.cycle = cycle;
      e.port = f.port;
      e.frame = f.key;
      e.class_id = f.class_id;
      e.dest = f.dest;
      e.cell_index = cell_number;
      e.last = last;
      e.error = error;
      events.push_back(e);
      if (!error) cells_in++;
    endfunction

    function void ingress_done(mlw_frame f, mlw_error_e error, longint cycle);
      f.error = error;
      f.received = 1'b1;
      f.last_cycle = cycle;
      f.epoch = epoch;
      if (error != f.intended_error) begin
        fail($sformatf(
             "testbench: %s was meant to carry error %s but was seen with %s",
             frame_name(
                 f
             ),
             f.intended_error.name(),
             error.name()
             ));
      end
      case (error)
        ERR_DEST:   error_dest[f.port]++;
        ERR_LENGTH: error_length[f.port]++;
        ERR_KEEP:   error_keep[f.port]++;
        default: begin
          rx_frames[f.port]++;
          for (int p = 0; p < num_ports; p++) begin
            if (!f.dest[p]) continue;
            waiting[p].items.push_back(f);
            outstanding++;
          end
        end
      endcase
      if (error != ERR_NONE) errored_total++;
    endfunction

    // EGRESS
    function mlw_frame egress_first(int port, logic [63:0] data, longint cycle);
      mlw_frame f;
      mlw_model_event e;
      int q;
      f = lookup(frame_key(int'(data[7:0]), int'(data[63:32])));
      if (data[15:8] != HEADER_MARKER[7:0] || f == null) begin
        fail($sformatf(
             "port %0d cycle %0d: first beat %016h names no frame that was sent", port, cycle, data
             ));
      end
      if (!f.received)
        fail($sformatf("port %0d: %s left before its tlast went in", port, frame_name(f)));
      if (f.error != ERR_NONE) begin
        fail($sformatf(
             "port %0d: %s with ingress error %s was sent", port, frame_name(f), f.error.name()));
      end
      if (f.epoch != epoch) begin
        fail($sformatf(
             "port %0d: %s, taken before the last reset, was sent after it", port, frame_name(f)));
      end
      if (!f.dest[port]) begin
        fail($sformatf(
             "port %0d: %s was sent to a port outside its destinations", port, frame_name(f)));
      end
      if (f.delivered[port]) fail($sformatf("port %0d: %s was sent twice", port, frame_name(f)));

      // Order within the queue
      q = queue_of(port, f.class_id);
      if (f.seq <= last_seq[q*num_ports+f.port]) begin
        fail($sformatf(
             "port %0d: %s left queue %0d after sequence number %0d of its own source",
             port,
             frame_name(
                 f
             ),
             q,
             last_seq[q*num_ports+f.port]
             ));
      end
      last_seq[q*num_ports+f.port] = f.seq;
      if (newest_frame[q] != null && newest_cycle[q] - f.last_cycle > longint'(order_margin)) begin
        fail($sformatf(
             "port %0d: %s (tlast in at cycle %0d) left queue %0d after %s (tlast in at %0d)",
             port,
             frame_name(
                 f
             ),
             f.last_cycle,
             q,
             frame_name(
                 newest_frame[q]
             ),
             newest_cycle[q]
             ));
      end
      if (f.last_cycle > newest_cycle[q]) begin
        newest_cycle[q] = f.last_cycle;
        newest_frame[q] = f;
      end

      // Figures
      if (queued_at_tlast[port]) begin
        gap.add(cycle - last_tlast[port]);
        if (cycle - last_tlast[port] > 24) long_gaps++;
        if (setup.check_egress_gap && cycle - last_tlast[port] > longint'(EGRESS_GAP_LIMIT)) begin
          fail($sformatf(
               "port %0d: %0d cycles from tlast at cycle %0d to the next first beat, with %s queued",
               port,
               cycle - last_tlast[port],
               last_tlast[port],
               frame_name(
                   waiting[port].items[0]
               )
               ));
        end
      end
      latency.add(cycle - f.last_cycle);
      if (last_tlast[port] <= f.last_cycle && waiting[port].items.size() != 0 &&
          waiting[port].items[0] == f) begin
        idle_latency.add(cycle - f.last_cycle);
      end
      sending[port] = 1'b1;

      e = new();
      e.kind = EV_EGRESS_FIRST;
      e.cycle = cycle;
      e.port = port;
      e.frame = f.key;
      events.push_back(e);
      return f;
    endfunction

    function void egress_cell(int port, mlw_frame f, int cell_number, longint cycle);
      mlw_model_event e = new();
      e.kind = EV_EGRESS_CELL;
      e.cycle = cycle;
      e.port = port;
      e.frame = f.key;
      e.cell_index = cell_number;
      events.push_back(e);
      cells_out++;
    endfunction

    function void egress_done(int port, mlw_frame f, longint cycle, bit gap_checked);
      mlw_model_event e = new();
      f.delivered |= 1 << port;
      tx_frames[port]++;
      frames_out++;
      bytes_out += longint'(f.length);
      last_egress   = cycle;
      sending[port] = 1'b0;
      foreach (waiting[port].items[i]) begin
        if (waiting[port].items[i] == f) begin
          waiting[port].items.delete(i);
          outstanding--;
          break;
        end
      end

      // Next frame already queued when this one ends
      last_tlast[port] = cycle;
      queued_at_tlast[port] = 1'b0;
      if (gap_checked) begin
        foreach (waiting[port].items[i]) begin
          if (waiting[port].items[i].last_cycle + longint'(order_margin) <= cycle) begin
            queued_at_tlast[port] = 1'b1;
            break;
          end
        end
      end

      e.kind  = EV_EGRESS_LAST;
      e.cycle = cycle;
      e.port  = port;
      e.frame = f.key;
      events.push_back(e);
    endfunction

    function void log_register(mlw_event_kind_e kind, int addr, int data, longint cycle);
      mlw_model_event e = new();
      e.kind  = kind;
      e.cycle = cycle;
      e.addr  = addr;
      e.data  = data;
      events.push_back(e);
    endfunction

    // Every copy not sent by now counts as dropped
    function void close_out();
      total_missing = 0;
      foreach (waiting[p]) begin
        foreach (waiting[p].items[i]) begin
          mlw_frame f = waiting[p].items[i];
          missing[queue_of(p, f.class_id)]++;
          f.missing |= 1 << p;
          total_missing++;
        end
      end
    endfunction

    function void observed_fates(ref int fates[longint]);
      fates.delete();
      foreach (frames[key]) if (frames[key].received) fates[key] = frames[key].delivered;
    endfunction

    function int missing_total();
      return total_missing;
    endfunction

    function string first_missing();
      foreach (waiting[p]) begin
        if (waiting[p].items.size() != 0) begin
          return $sformatf("%s for port %0d", frame_name(waiting[p].items[0]), p);
        end
      end
      return "none";
    endfunction
  endclass

  // SHARED OBJECTS
  mlw_traffic traffic;
  mlw_scoreboard scoreboard;

endpackage
