package mlw_ref_model_pkg;

  // REGISTER MAP
  localparam int REG_ID = 'h0000;
  localparam int REG_BUILD = 'h0004;
  localparam int REG_CONTROL = 'h0008;
  localparam int REG_FREE_CELLS = 'h0010;
  localparam int REG_FREE_ENTRIES = 'h0014;
  localparam int REG_HELD_CELLS = 'h0018;
  localparam int REG_HELD_ENTRIES = 'h001C;
  localparam int REG_MAX_QUEUE = 'h0020;
  localparam int REG_CLASS_LIMIT = 'h0040;
  localparam int REG_QUANTUM = 'h0080;
  localparam int REG_RESERVE = 'h0400;
  localparam int REG_DROP_COUNT = 'h0800;
  localparam int REG_PUSHOUT_COUNT = 'h0C00;
  localparam int REG_WATERMARK = 'h1000;
  localparam int REG_PORT_BASE = 'h2000;
  localparam int REG_PORT_STRIDE = 32;
  localparam int REG_RX_FRAMES = 'h0;
  localparam int REG_TX_FRAMES = 'h4;
  localparam int REG_ERROR_DEST = 'h8;
  localparam int REG_ERROR_LENGTH = 'hC;
  localparam int REG_ERROR_KEEP = 'h10;
  localparam int ID_VALUE = 'h4D4C_5701;
  localparam int COUNT_MASK = 'h1FFF;

  // ADMISSION CONSTANTS
  localparam int MAX_FRAME_CELLS = 32;
  localparam int ENTRY_RAISE_CYCLES = 43;  // H_e stays raised this long after an entry refusal
  // The trigger decides in cycle x on shared free and held of that cycle, the request follows in
  // x+1 and the logged response in x+2.
  localparam int TRIGGER_LAG = 2;
  localparam int MULTICAST_FREE_LAG = 8;  // pushout of a multicast copy to its free, not specified
  localparam int RAISE_LIMIT = 8191;  // a raise that reaches it stays there

  typedef enum int {
    EV_INGRESS_CELL,
    EV_EGRESS_FIRST,
    EV_EGRESS_CELL,
    EV_EGRESS_LAST,
    EV_CONFIG,
    EV_CHECK,
    EV_RESET,
    EV_PUSHOUT
  } mlw_event_kind_e;

  typedef enum int {
    VICTIM_EXACT,
    VICTIM_QUASI
  } mlw_victim_mode_e;

  typedef enum int {
    FRAME_ARRIVING,
    FRAME_STORED,
    FRAME_DROPPED,
    FRAME_ERRORED
  } mlw_frame_state_e;

  // One event seen at the ports, in cycle order
  class mlw_model_event;
    mlw_event_kind_e kind;
    longint cycle;
    int port;
    longint frame;
    int class_id;
    int dest;
    int cell_index;
    bit last;
    bit error;
    int addr;
    int data;
    int queue;
  endclass

  class mlw_model_frame;
    longint key;
    int port;
    int class_id;
    int dest;
    mlw_frame_state_e state;
    int copy_mask;
    int charge_queue;
    bit within_reserve;
    bit exempt;  // admitted on its charge queue's room
    bit exempt_open;  // exemption within the margins
    bit at_write;  // in flight at a RESERVE write in tail-drop mode
    int cells_written;
    int cells_charged;
    bit charged[$];
    int queued_mask;  // egress ports whose copy is still queued
    int copy_read[int];  // egress port to cells read, while that copy is sent
    int cells_freed;
    bit certain;  // first-cell decision outside every margin
    int ghost_cells;  // cells the block may still hold after an open drop
    bit phantom;  // admitted at an open decision on the strength of a logged pushout
    int phantom_count;
    longint ended;  // cycle of its last cell at the port
    string note;  // state at the first-cell decision
  endclass

  class mlw_model_queue;
    mlw_model_frame items[$];
  endclass

  class mlw_ref_model;
    int num_ports;
    int num_classes;
    int num_cells;
    int num_queues;
    mlw_victim_mode_e victim_mode;

    // Follow the frames seen at egress wherever timing leaves the decision open.
    bit follow_observed;

    // The log carries the block's pushouts, so the model removes copies when the block did.
    bit pushout_events;
    int unplaced_pushouts;
    int pushouts_above_headroom;
    int worst_pushout_shared_free;
    longint held_write_cycle;
    int held_before_write;  // largest held before the RESERVE writes that the trigger may not see
    longint unpromised_cycle[$];  // logged pushouts that freed a frame without a promise
    int unpromised_cells[$];

    // Egress ports between frames, and the order in which each port starts its copies
    bit port_sending[];
    longint start_order[][$];
    int start_next[];

    // Cells of never-sent frames that the model dropped at an open decision, which the block may
    // still be writing or may have stored for a later pushout
    int ghost_cells;
    int ghost_entries;
    mlw_model_frame ghosts[$];

    // Removal slots used by the followed pushouts, one a cycle
    longint follow_cycle;
    bit follow_active;

    // Cells of never-sent frames that the model admitted at an open decision because a logged
    // pushout could have taken them, which the block may have refused or cut
    int phantom_cells;

    // Last logged pushout that may have taken a frame of which no copy left, or -1. In tail-drop
    // mode an admitted frame is never cut, so a refused first cell of a frame without one wrote
    // nothing.
    longint gone_by[longint];
    int gone_ports[longint];  // egress ports whose queue has such a pushout

    // Every copy that the block stores and that never leaves is pushed out, so each queue's
    // logged pushouts still to come bound the copies of it that never left and may be stored.
    int pushouts_left[];
    int unsent[];  // copies held or arriving in the model that never left

    int cell_headroom;
    int entry_headroom;
    int raised_entry_headroom;
    longint entry_refused;  // last first cell with a copy refused for lack of an entry
    longint entry_refused_view;  // the same in any of the three views
    int observed[longint];

    // Largest gap between the ports' view and the block's own state
    int cell_margin;
    int tail_margin;
    int length_margin;
    int entry_margin;
    int used_margin;
    int room_margin;
    int order_margin;  // frames ending closer than this may be appended in either order
    int entry_lag;  // shared entries that the block's first cells may see below their value

    // CONFIGURATION
    bit pushout_enable;
    int reserve[];
    int class_limit[];

    // ACCOUNTING
    int free_cells;
    int queued_entries;
    int promised_entries;
    int len[];
    int frames[];
    int pending[];
    int pending_frames[];
    int used[];
    mlw_model_queue queues[];
    mlw_model_frame frame_table[longint];
    mlw_model_frame arriving[$];

    // RESERVE WRITES IN TAIL-DROP MODE
    int raise[];
    int shortfall[];
    longint shortfall_written[];  // cycle of the last tail-drop write to each queue
    int frames_at_write;  // frames in flight at a write that have not ended yet

    // RESERVE and CONTROL writes of the whole log, in order
    longint write_cycle[$];
    int write_queue[$];  // -1 for CONTROL
    int write_value[$];
    int next_write;

    // QUASI-LONGEST QUEUE
    int max_queue;
    int runner_up;
    int scan_pointer;
    int sweep_best;
    longint now;

    // RESULTS
    int drop_count[];
    int pushout_count[];
    int decisions;
    int cell_decisions;
    int uncertain_decisions;
    int uncertain_first;
    int dropped_copies;
    int pushouts;
    real victim_ratio_sum;
    int victim_ratio_count;
    int checks_done;
    string failures[$];

    // Decisions between these cycles are printed
    longint trace_from = -1;
    longint trace_to = -1;

    function new(int ports, int classes, int cells, mlw_victim_mode_e mode);
      num_ports = ports;
      num_classes = classes;
      num_cells = cells;
      num_queues = ports * classes;
      victim_mode = mode;
      follow_observed = 1'b1;
      cell_margin = 3 * ports + 8;
      tail_margin = 2 * MAX_FRAME_CELLS + 2 * ports;
      length_margin = MAX_FRAME_CELLS + 8;
      entry_margin = 2 * ports;
      used_margin = 4;
      room_margin = used_margin + MAX_FRAME_CELLS;
      order_margin = 4 * ports + 32;
      entry_lag = 2 * ports + 4;
      cell_headroom = (cells / 4 < 32) ? cells / 4 : 32;
      entry_headroom = (cells / 4 < 2 * ports) ? cells / 4 : 2 * ports;
      raised_entry_headroom = (45 - ports > 2 * ports) ? 45 - ports : 2 * ports;
      if (raised_entry_headroom > cells / 4) raised_entry_headroom = cells / 4;
      reserve = new[num_queues];
      class_limit = new[num_classes];
      len = new[num_queues];
      frames = new[num_queues];
      pending = new[num_queues];
      pending_frames = new[num_queues];
      used = new[num_queues];
      raise = new[num_queues];
      shortfall = new[num_queues];
      shortfall_written = new[num_queues];
      pushouts_left = new[num_queues];
      unsent = new[num_queues];
      queues = new[num_queues];
      port_sending = new[num_ports];
      start_order = new[num_ports];
      start_next = new[num_ports];
      drop_count = new[num_queues];
      pushout_count = new[num_queues];
      foreach (queues[q]) queues[q] = new();
      reset_config();
      reset_state();
    endfunction

    function void reset_config();
      pushout_enable = 1'b1;
      foreach (reserve[q]) reserve[q] = is_protected(q) ? num_cells / (8 * num_ports) : 0;
      foreach (class_limit[c]) class_limit[c] = num_cells;
    endfunction

    function void reset_state();
      free_cells = num_cells;
      queued_entries = 0;
      promised_entries = 0;
      foreach (len[q]) begin
        len[q] = 0;
        frames[q] = 0;
        pending[q] = 0;
        pending_frames[q] = 0;
        used[q] = 0;
        raise[q] = 0;
        shortfall[q] = 0;
        shortfall_written[q] = -1000;
        unsent[q] = 0;
        queues[q].items.delete();
      end
      foreach (port_sending[p]) port_sending[p] = 1'b0;
      frames_at_write = 0;
      held_write_cycle = -1000;
      held_before_write = 0;
      unpromised_cycle.delete();
      unpromised_cells.delete();
      entry_refused = -1000;
      entry_refused_view = -1000;
      frame_table.delete();
      arriving.delete();
      ghost_cells = 0;
      ghost_entries = 0;
      ghosts.delete();
      phantom_cells = 0;
      follow_cycle = now;
      follow_active = 1'b0;
      max_queue = 0;
      runner_up = 0;
      scan_pointer = 0;
      sweep_best = -1;
    endfunction

    function void clear_results();
      foreach (drop_count[q]) begin
        drop_count[q] = 0;
        pushout_count[q] = 0;
      end
      decisions = 0;
      cell_decisions = 0;
      uncertain_decisions = 0;
      uncertain_first = 0;
      dropped_copies = 0;
      pushouts = 0;
      victim_ratio_sum = 0.0;
      victim_ratio_count = 0;
      checks_done = 0;
      unplaced_pushouts = 0;
      pushouts_above_headroom = 0;
      worst_pushout_shared_free = 0;
      failures.delete();
    endfunction

    // TERMS
    function bit is_protected(int q);
      return (q % num_classes) == num_classes - 1;
    endfunction

    function int queue_of(int port, int class_id);
      return port * num_classes + class_id;
    endfunction

    function int head_cells(int q);
      if (queues[q].items.size() == 0) return 0;
      return queues[q].items[0].cells_written;
    endfunction

    function int key_of(int q, int extra);
      return key_after(q, 0, extra);
    endfunction

    // The key once the first skip copies of q have left
    function int key_after(int q, int skip, int extra);
      int length;
      if (is_protected(q) || queues[q].items.size() <= skip) return 0;
      length = len[q] + extra;
      for (int i = 0; i < skip; i++) length -= queues[q].items[i].cells_written;
      if (length - queues[q].items[skip].cells_written < reserve[q]) return 0;
      return length - reserve[q];
    endfunction

    function int exact_max(int extra);
      int best = 0;
      for (int q = 1; q < num_queues; q++) if (key_of(q, extra) > key_of(best, extra)) best = q;
      return best;
    endfunction

    function int victim_queue();
      return (victim_mode == VICTIM_EXACT) ? exact_max(0) : max_queue;
    endfunction

    function int held_cells();
      int sum = 0;
      foreach (reserve[q]) if (reserve[q] > used[q]) sum += reserve[q] - used[q];
      return sum;
    endfunction

    function int held_entries();
      int sum = 0;
      foreach (reserve[q]) begin
        if (reserve[q] > frames[q] + pending_frames[q])
          sum += reserve[q] - frames[q] - pending_frames[q];
      end
      return sum;
    endfunction

    // A cell reaches the write slot some cycles after the port shows it, so a RESERVE or CONTROL
    // write logged up to order_margin cycles later may already apply to it. Each such write opens
    // one more view, with it and the writes before it applied as the block would.
    function int views();
      int count = 1;
      for (int i = next_write; i < write_cycle.size(); i++) begin
        if (write_cycle[i] > now + longint'(order_margin)) break;
        count++;
      end
      return count;
    endfunction

    int saved_reserve[];
    int saved_shortfall[];
    int saved_raise[];
    longint saved_written[];
    bit saved_enable;

    function void open_view(int view);
      if (view == 0) return;
      saved_reserve = reserve;
      saved_shortfall = shortfall;
      saved_raise = raise;
      saved_written = shortfall_written;
      saved_enable = pushout_enable;
      for (int i = next_write; i < next_write + view; i++) begin
        if (write_queue[i] < 0) pushout_enable = write_value[i][0];
        else set_reserve(write_queue[i], write_value[i]);
      end
    endfunction

    function void close_view(int view);
      if (view == 0) return;
      reserve = saved_reserve;
      shortfall = saved_shortfall;
      raise = saved_raise;
      shortfall_written = saved_written;
      pushout_enable = saved_enable;
    endfunction

    function int free_entries();
      return num_cells - queued_entries - promised_entries;
    endfunction

    function int shared_free();
      int value = free_cells - held_cells();
      return (value > 0) ? value : 0;
    endfunction

    function int shared_entries();
      int value = free_entries() - held_entries();
      return (value > 0) ? value : 0;
    endfunction

    function int clamp(int value, int low, int high);
      if (value < low) return low;
      if (value > high) return high;
      return value;
    endfunction

    // Cells still owed to frames in flight under tail drop
    function int frame_rest(mlw_model_frame f);
      return (f.cells_written < MAX_FRAME_CELLS) ? MAX_FRAME_CELLS - f.cells_written : 0;
    endfunction

    // A frame that is not exempt is also owed the cells it charged, because once the reserve is
    // used up those cells must come from the shared pool.
    function int shared_rest(mlw_model_frame f);
      return frame_rest(f) + f.cells_charged;
    endfunction

    function int tail_rest();
      int sum = 0;
      foreach (arriving[i]) if (!arriving[i].exempt) sum += shared_rest(arriving[i]);
      return sum;
    endfunction

    function int flight_rest();
      int sum = 0;
      foreach (arriving[i]) sum += arriving[i].exempt ? frame_rest(arriving[i]) : shared_rest(arriving[i]);
      return sum;
    endfunction

    function int owed(int q);
      int sum = 0;
      foreach (arriving[i]) begin
        if (arriving[i].exempt && arriving[i].charge_queue == q) sum += frame_rest(arriving[i]);
      end
      return sum;
    endfunction

    function int shortfall_total();
      int sum = 0;
      foreach (shortfall[q]) sum += shortfall[q];
      return sum;
    endfunction

    function int raise_total();
      int sum = 0;
      foreach (raise[q]) sum += raise[q];
      return sum;
    endfunction

    // Between writes a queue's shortfall only falls, as its owed cells are written, its owed frames
    // end or its used cells are freed. A change in the cycle of the write is part of the write.
    function void lower_shortfall(int q);
      int room;
      int value;
      if (q < 0 || (shortfall[q] == 0 && now != shortfall_written[q])) return;
      room = (reserve[q] > used[q]) ? reserve[q] - used[q] : 0;
      value = (owed(q) > room) ? owed(q) - room : 0;
      if (now == shortfall_written[q] || value < shortfall[q]) shortfall[q] = value;
    endfunction

    function int entry_headroom_at(longint refused);
      return (now <= refused + longint'(ENTRY_RAISE_CYCLES)) ? raised_entry_headroom : entry_headroom;
    endfunction

    function int reserve_room(int q);
      int room = reserve[q] - used[q];
      foreach (arriving[i]) begin
        if (arriving[i].exempt && arriving[i].charge_queue == q) room -= frame_rest(arriving[i]);
      end
      return room;
    endfunction

    // ADMISSION
    // The bias moves every quantity that timing can blur by its margin: -1 is the strictest
    // view of the block's state, +1 the most lenient and 0 the model's own.
    function int free_view_of(int bias);
      int view = free_cells + bias * cell_margin;
      if (bias < 0) view -= ghost_cells;
      if (bias > 0) view += phantom_cells;
      return clamp(view, 0, num_cells);
    endfunction

    function void evaluate_first(mlw_model_frame f, int bias, output int mask, output bit write,
                                 output bit exempt, output bit entry_short);
      int free_view = free_view_of(bias);
      int shared_view = clamp(free_view - held_cells(), 0, num_cells);
      int entries_view = clamp(free_entries() + bias * entry_margin - ((bias < 0) ? ghost_entries : 0),
                               0, num_cells);
      int shared_entries_view = clamp(entries_view - held_entries() - ((bias < 0) ? entry_lag : 0),
                                      0, num_cells);
      int rest_view = clamp(tail_rest() - bias * tail_margin, 0, num_cells);
      int flight_view = clamp(flight_rest() - bias * tail_margin, 0, num_cells);
      int max_key_view = key_of(exact_max(bias * length_margin), bias * length_margin);
      int taken = 0;
      bit inside_reserve = 1'b1;
      int charge_queue = -1;
      mask = 0;
      write = 1'b0;
      exempt = 1'b0;
      entry_short = 1'b0;

      // Copy mask, ranked by destination port, each accepted copy taking one entry
      for (int p = 0; p < num_ports; p++) begin
        int q;
        int length_view;
        bit outside;
        bit refuse = 1'b0;
        if (!f.dest[p]) continue;
        q = queue_of(p, f.class_id);
        // Cells of other frames for q may reach the slot before or after this one
        length_view = clamp(len[q] + pending[q] - bias * length_margin, 0, 2 * num_cells);
        if (length_view >= class_limit[f.class_id]) refuse = 1'b1;
        outside = frames[q] + pending_frames[q] >= reserve[q];
        // A copy already over its class limit is refused for the limit and leaves H_e alone
        if (!refuse && (entries_view - taken <= 0 || (outside && shared_entries_view - taken <= 0))) begin
          refuse = 1'b1;
          entry_short = 1'b1;
        end
        if (!refuse) begin
          mask |= 1 << p;
          taken++;
        end
      end
      if (mask == 0) return;

      // Reserve and charge queue
      for (int p = 0; p < num_ports; p++) begin
        int q;
        if (!mask[p]) continue;
        q = queue_of(p, f.class_id);
        if (charge_queue < 0) charge_queue = q;
        if (!reserve_open(q, bias)) inside_reserve = 1'b0;
      end

      // Exemption, decided in both modes: room on the charge queue, and free cells for every
      // frame in flight
      exempt = inside_reserve && free_view > 0 &&
          reserve_room(charge_queue) + bias * room_margin >= MAX_FRAME_CELLS &&
          free_view >= MAX_FRAME_CELLS + flight_view + shortfall_total();

      // Pushout mode
      if (pushout_enable) begin
        if (inside_reserve && reserve_open(charge_queue, bias) && free_view > 0) write = 1'b1;
        else write = shared_view > 0 && (shared_view > cell_headroom || max_key_view > 0);
        exempt &= write;
        return;
      end

      // Tail-drop mode
      if (exempt) begin
        write = 1'b1;
        return;
      end
      write = shared_view > 0 && shared_view >= MAX_FRAME_CELLS + rest_view + shortfall_total();
    endfunction

    function bit reserve_open(int q, int bias);
      int used_view;
      if (reserve[q] == 0) return 1'b0;
      used_view = used[q] - bias * used_margin;
      return used_view < reserve[q];
    endfunction

    // A raise keeps the cells it moved into held available to the frames in flight. In tail-drop
    // mode an exempt frame takes its uncharged cells from free, because its exemption already
    // counted the whole rest of the frame there.
    function bit evaluate_cell(mlw_model_frame f, int bias);
      int free_view = free_view_of(bias);
      bit exempt_view = (f.exempt_open && bias != 0) ? bias > 0 : f.exempt;
      if (f.within_reserve && reserve_open(f.charge_queue, bias) && free_view > 0) return 1'b1;
      if (exempt_view && !pushout_enable) return free_view > 0;
      return free_view - held_cells() + raise_total() > 0;
    endfunction

    function void write_cell(mlw_model_frame f);
      bit charge;
      charge = f.within_reserve && used[f.charge_queue] < reserve[f.charge_queue] && free_cells > 0;
      f.charged.push_back(charge);
      if (charge) begin
        used[f.charge_queue]++;
        f.cells_charged++;
      end
      f.cells_written++;
      free_cells--;
      if (f.phantom) begin
        f.phantom_count++;
        phantom_cells++;
      end
      for (int p = 0; p < num_ports; p++) if (f.copy_mask[p]) pending[queue_of(p, f.class_id)]++;
      lower_shortfall(f.charge_queue);
    endfunction

    function bit tracing();
      return trace_from >= 0 && now >= trace_from && now <= trace_to;
    endfunction

    function void count_drops(mlw_model_frame f, int mask);
      for (int p = 0; p < num_ports; p++) begin
        if (!mask[p]) continue;
        drop_count[queue_of(p, f.class_id)]++;
        dropped_copies++;
      end
    endfunction

    // The raise and the shortfalls last until every frame in flight at a write has ended
    function void end_flight(mlw_model_frame f);
      foreach (arriving[i]) begin
        if (arriving[i] == f) begin
          arriving.delete(i);
          break;
        end
      end
      lower_shortfall(f.charge_queue);
      if (!f.at_write) return;
      f.at_write = 1'b0;
      frames_at_write--;
      if (frames_at_write == 0) clear_reserve_write();
    endfunction

    function void clear_reserve_write();
      foreach (shortfall[q]) begin
        raise[q] = 0;
        shortfall[q] = 0;
      end
    endfunction

    // Give back the cells of a frame that leaves before its last cell
    function void abandon(mlw_model_frame f);
      count_unsent(f, f.copy_mask, -1);
      drop_phantom(f);
      free_cells += f.cells_written;
      foreach (f.charged[i]) if (f.charged[i]) used[f.charge_queue]--;
      for (int p = 0; p < num_ports; p++) begin
        int q;
        if (!f.copy_mask[p]) continue;
        q = queue_of(p, f.class_id);
        pending[q] -= f.cells_written;
        pending_frames[q]--;
        promised_entries--;
      end
      end_flight(f);
    endfunction

    function int seen_mask(longint key);
      return observed.exists(key) ? observed[key] : 0;
    endfunction

    // Copies that never left, with a logged pushout of their queue that could have taken them and
    // one to spare for them, counting the frame's own copies as held once it is admitted
    function int storable_mask(mlw_model_frame f, int ports, bit admitted);
      int seen = seen_mask(f.key);
      int gone = gone_ports.exists(f.key) ? gone_ports[f.key] : 0;
      int mask = 0;
      if (!pushout_events) return 0;
      for (int p = 0; p < num_ports; p++) begin
        int q;
        if (!ports[p] || seen[p] || !gone[p]) continue;
        q = queue_of(p, f.class_id);
        if (pushouts_left[q] > unsent[q] - int'(admitted)) mask |= 1 << p;
      end
      return mask;
    endfunction

    function int certain_unsent(int q);
      int port = q / num_classes;
      int count = 0;
      foreach (queues[q].items[i]) begin
        mlw_model_frame f = queues[q].items[i];
        if (!f.phantom && ((seen_mask(f.key) >> port) & 1) == 0) count++;
      end
      foreach (arriving[i]) begin
        if (arriving[i].phantom || arriving[i].class_id != q % num_classes) continue;
        if (arriving[i].copy_mask[port] && ((seen_mask(arriving[i].key) >> port) & 1) == 0) count++;
      end
      return count;
    endfunction

    function void count_unsent(mlw_model_frame f, int ports, int step);
      int seen = seen_mask(f.key);
      for (int p = 0; p < num_ports; p++) if (ports[p] && !seen[p]) unsent[queue_of(p, f.class_id)] += step;
    endfunction

    function string frame_name(longint key);
      return $sformatf("frame %0d:%0d", int'(key >> 32), int'(key[31:0]));
    endfunction

    function void first_cell(mlw_model_event event_in);
      mlw_model_frame f = new();
      int mask_strict, mask_loose, mask;
      bit write_strict, write_loose, write;
      bit exempt, exempt_strict, exempt_loose;
      bit short_strict, short_loose, short_own;
      int seen;
      f.key = event_in.frame;
      f.port = event_in.port;
      f.class_id = event_in.class_id;
      f.dest = event_in.dest;
      f.charge_queue = -1;
      frame_table[f.key] = f;
      if (event_in.error) begin
        f.state = FRAME_ERRORED;
        return;
      end

      // Strictest and most lenient over the margins and the views
      mask_strict = f.dest;
      write_strict = 1'b1;
      mask_loose = 0;
      write_loose = 1'b0;
      short_strict = 1'b0;
      short_loose = 1'b0;
      exempt_strict = 1'b1;
      exempt_loose = 1'b0;
      for (int view = 0; view < views(); view++) begin
        int mask_view;
        bit write_view, exempt_view, short_view;
        open_view(view);
        evaluate_first(f, -1, mask_view, write_view, exempt_view, short_view);
        mask_strict &= mask_view;
        write_strict &= write_view;
        exempt_strict &= exempt_view;
        short_strict |= short_view;
        evaluate_first(f, 1, mask_view, write_view, exempt_view, short_view);
        mask_loose |= mask_view;
        write_loose |= write_view;
        exempt_loose |= exempt_view;
        short_loose |= short_view;
        close_view(view);
      end
      evaluate_first(f, 0, mask, write, exempt, short_own);
      if (short_own) entry_refused = now;
      if (short_strict || short_loose || short_own) entry_refused_view = now;
      decisions++;
      seen = seen_mask(f.key);
      f.note = $sformatf(
          "class %0d dest %0h at cycle %0d: free %0d, held %0d, shared free %0d, rest %0d, shortfall %0d, largest key %0d, %s%s, copy mask %0h or %0h",
          f.class_id,
          f.dest,
          event_in.cycle,
          free_cells,
          held_cells(),
          shared_free(),
          tail_rest(),
          shortfall_total(),
          key_of(
              exact_max(0), 0
          ),
          pushout_enable ? "pushout" : "tail drop",
          ((write_strict ? mask_strict : 0) != (write_loose ? mask_loose : 0)) ?
              ", within margin" : "",
          write_strict ? mask_strict : 0,
          write_loose ? mask_loose : 0
      );
      // A frame that no view writes is dropped whole, so its copy masks do not matter
      f.certain = (write_strict ? mask_strict : 0) == (write_loose ? mask_loose : 0);
      if (!f.certain) begin
        uncertain_decisions++;
        uncertain_first++;
        if (follow_observed) begin
          int storable = storable_mask(f, mask_loose, 1'b0);
          mask = mask_strict | (mask_loose & (seen | storable));
          if (write_strict != write_loose) write = (seen != 0) || ((mask & storable) != 0);
          if (seen == 0 && (mask & storable) != 0) f.phantom = 1'b1;
        end
      end
      if (tracing()) begin
        $display("model cycle %0d: %s first cell, %s, %s", now, frame_name(f.key), f.note,
                 (mask != 0 && write) ? "written" : "dropped");
      end

      if (mask == 0 || !write) begin
        f.state = FRAME_DROPPED;
        count_drops(f, f.dest);
        if (!f.certain && follow_observed && (pushout_enable || may_be_stored(f))) begin
          track_ghost(f, 1);
          if (event_in.last) end_ghost(f, event_in.cycle);
        end
        return;
      end
      count_drops(f, f.dest & ~mask);
      f.state = FRAME_ARRIVING;
      f.copy_mask = mask;
      f.exempt = exempt;
      f.exempt_open = exempt_strict != exempt_loose;
      f.within_reserve = 1'b1;
      for (int p = 0; p < num_ports; p++) begin
        int q;
        if (!mask[p]) continue;
        q = queue_of(p, f.class_id);
        if (f.charge_queue < 0) f.charge_queue = q;
        if (used[q] >= reserve[q]) f.within_reserve = 1'b0;
        pending_frames[q]++;
        promised_entries++;
      end
      count_unsent(f, mask, 1);
      arriving.push_back(f);
      write_cell(f);
      if (event_in.last) append(f);
    endfunction

    function void later_cell(mlw_model_frame f, mlw_model_event event_in);
      bit write_strict, write_loose, write;
      if (f.ghost_cells != 0) begin
        if (event_in.error) track_ghost(f, -f.ghost_cells);
        else track_ghost(f, 1);
        if (event_in.last && !event_in.error) end_ghost(f, event_in.cycle);
      end
      if (f.state != FRAME_ARRIVING) return;
      if (event_in.error) begin
        abandon(f);
        f.state = FRAME_ERRORED;
        return;
      end
      write_strict = 1'b1;
      write_loose = 1'b0;
      for (int view = 0; view < views(); view++) begin
        open_view(view);
        write_strict &= evaluate_cell(f, -1);
        write_loose |= evaluate_cell(f, 1);
        close_view(view);
      end
      write = evaluate_cell(f, 0);
      cell_decisions++;
      if (write_strict != write_loose) begin
        uncertain_decisions++;
        if (follow_observed) write = (seen_mask(f.key) != 0) || (storable_mask(f, f.copy_mask, 1'b1) != 0);
        if (write && seen_mask(f.key) == 0 && !f.phantom) begin
          f.phantom = 1'b1;
          f.phantom_count = f.cells_written;
          phantom_cells += f.cells_written;
        end
      end
      if (tracing()) begin
        $display(
            "model cycle %0d: %s cell %0d, free %0d, held %0d, shared free %0d, %s%s",
            now, frame_name(f.key), event_in.cell_index, free_cells, held_cells(), shared_free(),
            write ? "written" : "dropped",
            (write_strict != write_loose) ? " within margin" : "");
      end
      if (!write) begin
        if (write_strict != write_loose && follow_observed) begin
          track_ghost(f, f.cells_written + 1);
          if (event_in.last) end_ghost(f, event_in.cycle);
        end
        abandon(f);
        count_drops(f, f.copy_mask);
        f.state = FRAME_DROPPED;
        return;
      end
      write_cell(f);
      if (event_in.last) append(f);
    endfunction

    // A frame dropped at an open decision may still be written by the block until its last cell,
    // and may then be stored until the block pushes it out. The pushout must come before any later
    // frame of the same queue is sent, because pushout takes the head.
    // A frame that the block may hold also takes an entry for each of its destinations
    function void track_ghost(mlw_model_frame f, int cells);
      bit held_before = f.ghost_cells != 0;
      f.ghost_cells += cells;
      ghost_cells += cells;
      if (!held_before && f.ghost_cells != 0) ghost_entries += $countones(f.dest);
      if (held_before && f.ghost_cells == 0) ghost_entries -= $countones(f.dest);
    endfunction

    function void end_ghost(mlw_model_frame f, longint cycle);
      f.ended = cycle;
      ghosts.push_back(f);
    endfunction

    function bit may_be_stored(mlw_model_frame f);
      return !pushout_events || last_pushout(f) >= 0;
    endfunction

    function longint last_pushout(mlw_model_frame f);
      return gone_by.exists(f.key) ? gone_by[f.key] : -1;
    endfunction

    function bit ghost_in_queue(mlw_model_frame g, int q);
      return g.class_id == q % num_classes && g.dest[q/num_classes];
    endfunction

    function void release_ghosts(int q, longint ended_by, bit oldest_only);
      for (int i = 0; i < ghosts.size(); i++) begin
        if (!ghost_in_queue(ghosts[i], q) || ghosts[i].ended > ended_by) continue;
        track_ghost(ghosts[i], -ghosts[i].ghost_cells);
        ghosts.delete(i);
        if (oldest_only) return;
        i--;
      end
    endfunction

    function void append(mlw_model_frame f);
      end_flight(f);
      f.state = FRAME_STORED;
      f.ended = now;
      for (int p = 0; p < num_ports; p++) begin
        int q;
        if (!f.copy_mask[p]) continue;
        q = queue_of(p, f.class_id);
        queues[q].items.push_back(f);
        len[q] += f.cells_written;
        frames[q]++;
        pending[q] -= f.cells_written;
        pending_frames[q]--;
        promised_entries--;
        queued_entries++;
        f.queued_mask |= 1 << p;
        if (key_of(q, 0) > key_of(max_queue, 0)) max_queue = q;
      end
    endfunction

    // Remove one copy from its queue, wherever it stands
    function bit unlink(mlw_model_frame f, int port);
      int q = queue_of(port, f.class_id);
      if (!f.queued_mask[port]) return 1'b0;
      foreach (queues[q].items[i]) begin
        if (queues[q].items[i] == f) begin
          queues[q].items.delete(i);
          break;
        end
      end
      len[q] -= f.cells_written;
      frames[q]--;
      queued_entries--;
      f.queued_mask &= ~(1 << port);
      count_unsent(f, 1 << port, -1);
      after_removal(q);
      return 1'b1;
    endfunction

    // A frame's cells are freed together after its last copy. The port has two cells of a copy
    // ahead of its output, so the last cell is read about when the port finishes the third from
    // last.
    function void release_cells(mlw_model_frame f);
      int read_out = (f.cells_written > 2) ? f.cells_written - 2 : 0;
      if (f.queued_mask != 0) return;
      foreach (f.copy_read[p]) if (f.copy_read[p] < read_out) return;
      while (f.cells_freed < f.cells_written) begin
        free_cells++;
        if (f.charged[f.cells_freed]) used[f.charge_queue]--;
        f.cells_freed++;
      end
      if (f.cells_charged != 0) lower_shortfall(f.charge_queue);
      drop_phantom(f);
    endfunction

    function void drop_phantom(mlw_model_frame f);
      phantom_cells -= f.phantom_count;
      f.phantom_count = 0;
    endfunction

    // MAX TRACKING
    function void after_removal(int q);
      if (q == max_queue && key_of(runner_up, 0) > key_of(q, 0)) max_queue = runner_up;
      else if (key_of(q, 0) > key_of(max_queue, 0)) max_queue = q;
    endfunction

    function void scan_step();
      int s = scan_pointer;
      if (key_of(s, 0) > key_of(max_queue, 0)) max_queue = s;
      if (s != max_queue && (sweep_best < 0 || key_of(s, 0) > key_of(sweep_best, 0)))
        sweep_best = s;
      scan_pointer = (s + 1) % num_queues;
      if (scan_pointer == 0) begin
        runner_up  = (sweep_best < 0) ? 0 : sweep_best;
        sweep_best = -1;
      end
    endfunction

    // Far from the pushout region the scan has long settled, so Max is taken as exact there.
    function void advance(longint cycle);
      longint steps = cycle - now;
      if (steps < 0) steps = 0;
      now = cycle;
      if (victim_mode == VICTIM_EXACT) return;
      if (shared_free() > 4 * cell_headroom) begin
        max_queue = exact_max(0);
        return;
      end
      if (steps > 2 * num_queues) steps = 2 * num_queues;
      for (longint i = 0; i < steps; i++) scan_step();
    endfunction

    // PUSHOUT
    function void run_pushout();
      for (int guard = 0; guard < num_cells; guard++) begin
        int victim;
        int longest;
        mlw_model_frame f;
        if (!pushout_enable) return;
        victim = victim_queue();
        if (key_of(victim, 0) <= 0) return;
        if (shared_free() > cell_headroom && shared_entries() > entry_headroom_at(entry_refused)) return;
        longest = len[exact_max(0)];
        victim_ratio_sum += (longest > 0) ? real'(len[victim]) / real'(longest) : 1.0;
        victim_ratio_count++;
        f = queues[victim].items[0];
        void'(unlink(f, victim / num_classes));
        pushout_count[victim]++;
        pushouts++;
        release_cells(f);
      end
    endfunction

    // A port chooses its next frame when it accepts the tlast of its current one, or at once when
    // idle, and that frame leaves its queue then. Until its first beat the model still holds it, so
    // a head copy that is its port's next start may already be gone from the block's queue.
    function bit head_dequeued(int q);
      int port = q / num_classes;
      mlw_model_frame f;
      if (queues[q].items.size() == 0 || port_sending[port]) return 1'b0;
      if (start_next[port] >= start_order[port].size()) return 1'b0;
      f = queues[q].items[0];
      return start_order[port][start_next[port]] == f.key;
    endfunction

    // When following the ports, a copy that never left may be pushed out wherever the block could
    // have done so: the pool is within its margin of the headroom, and the copy heads a queue that
    // can be a victim. A head that its port may already have dequeued is passed over, because
    // pushout then takes the copy behind it.
    // The block may still hold the cells and entries of frames that the model dropped at open
    // decisions, so its trigger can hold while the model's own shared pools are above the margin.
    function bit follow_trigger();
      int shared_low = clamp(free_cells - ghost_cells - held_cells(), 0, num_cells);
      int entries_low = clamp(shared_entries() - ghost_entries, 0, num_cells);
      return pushout_enable &&
          (shared_low <= cell_headroom + cell_margin ||
           entries_low <= entry_headroom_at(entry_refused_view) + entry_margin);
    endfunction

    // The heaviest queue whose next removable copy never left, or -1
    function int follow_victim(output int skip);
      int best = -1;
      int best_skip = 0;
      for (int q = 0; q < num_queues; q++) begin
        int port = q / num_classes;
        int q_skip = head_dequeued(q) ? 1 : 0;
        if (key_after(q, q_skip, length_margin) <= 0) continue;
        if ((seen_mask(queues[q].items[q_skip].key) & (1 << port)) != 0) continue;
        if (best < 0 || key_after(q, q_skip, 0) > key_after(best, best_skip, 0)) begin
          best = q;
          best_skip = q_skip;
        end
      end
      skip = best_skip;
      return best;
    endfunction

    // The block removes one copy a cycle, and only while the trigger holds. Removing every
    // candidate at once would free cells that the block frees much later, so the model would
    // then admit for certain frames that the block refused, and later refuse frames it kept.
    function void follow_pushout();
      if (!follow_active && follow_cycle < now - 1) follow_cycle = now - 1;
      while (follow_cycle < now && follow_trigger()) begin
        int skip;
        int q = follow_victim(skip);
        int port;
        mlw_model_frame f;
        if (q < 0) break;
        port = q / num_classes;
        f = queues[q].items[skip];
        if (tracing()) begin
          $display("model cycle %0d: %s pushed out of queue %0d at shared free %0d%s", now,
                   frame_name(f.key), q, shared_free(),
                   (skip != 0) ? ", behind a dequeued head" : "");
        end
        void'(unlink(f, port));
        pushout_count[q]++;
        pushouts++;
        release_cells(f);
        follow_cycle++;
      end
      // Cycles without a trigger or a candidate give no removals to later events
      follow_active = follow_trigger();
      if (follow_cycle < now) begin
        int skip;
        if (!follow_active || follow_victim(skip) < 0) follow_cycle = now;
      end
    endfunction

    // Cells freed by recent pushouts that may have promised none
    function int unpromised_recent();
      int sum = 0;
      while (unpromised_cycle.size() != 0 &&
             unpromised_cycle[0] + longint'(MULTICAST_FREE_LAG) <= now) begin
        void'(unpromised_cycle.pop_front());
        void'(unpromised_cells.pop_front());
      end
      foreach (unpromised_cells[i]) sum += unpromised_cells[i];
      return sum;
    endfunction

    // The last remaining copy of a frame promises its cells, as a unicast copy does. When another
    // copy was still being sent, the block may have released that copy after the request, so the
    // pushed copy was not the last one there and promised nothing.
    function void push_copy_out(mlw_model_frame f, int port);
      int freed = f.cells_freed;
      bit sending_other = f.copy_read.size() != 0;
      void'(unlink(f, port));
      release_cells(f);
      if (sending_other && f.cells_freed > freed) begin
        unpromised_cycle.push_back(now);
        unpromised_cells.push_back(f.cells_freed - freed);
      end
    endfunction

    // The block's pushout takes the first copy of the queue that never left, because the copy
    // ahead of it may already have been dequeued without its first beat at the port. A pushout
    // needs shared free plus the promised cells at most H, or the same for entries at H_e. The
    // model frees a pushed copy's cells at once, which stands for the promise, so its shared free
    // less the cells of frames dropped at open decisions may exceed H by the free-cell margin only.
    // The trigger may still see held from before a RESERVE write of the last few cycles, and may
    // not yet count a frame freed by a recent pushout that promised none.
    function void pushout_event(mlw_model_event event_in);
      int q = event_in.queue;
      int port = q / num_classes;
      int held_high = held_cells();
      int unpromised = unpromised_recent();
      int shared_low;
      bit spare;
      if (!follow_observed) return;
      pushouts_left[q]--;
      if (now <= held_write_cycle + longint'(TRIGGER_LAG) && held_before_write > held_high)
        held_high = held_before_write;
      shared_low = clamp(free_cells - ghost_cells - held_high - unpromised, 0, num_cells);
      if (tracing()) begin
        $display("model cycle %0d: pushout of queue %0d, free %0d, held %0d (trigger may see %0d), ghost cells %0d, unpromised cells %0d, shared free at least %0d, %0d frames in flight",
                 now, q, free_cells, held_cells(), held_high, ghost_cells, unpromised, shared_low,
                 arriving.size());
      end
      if (shared_low > cell_headroom + cell_margin &&
          shared_entries() > entry_headroom_at(entry_refused_view) + entry_margin) begin
        pushouts_above_headroom++;
        if (shared_low > worst_pushout_shared_free) worst_pushout_shared_free = shared_low;
        if (pushouts_above_headroom <= 16) begin
          failures.push_back($sformatf(
                             "cycle %0d: pushout of queue %0d with shared free at least %0d and shared entries %0d, above H %0d and H_e %0d by more than the margins",
                             event_in.cycle,
                             q,
                             shared_low,
                             shared_entries(),
                             cell_headroom,
                             entry_headroom_at(entry_refused_view)
                             ));
        end
      end
      // The pushouts still to come must cover the copies admitted for certain. Without one to
      // spare, a copy admitted on the strength of a pushout was refused or cut by the block.
      spare = pushouts_left[q] >= certain_unsent(q);
      for (int i = 0; i < queues[q].items.size(); i++) begin
        mlw_model_frame f = queues[q].items[i];
        if ((seen_mask(f.key) & (1 << port)) != 0) continue;
        push_copy_out(f, port);
        if (f.phantom && !spare) begin
          drop_count[q]++;
          dropped_copies++;
          i--;
          continue;
        end
        if (tracing()) begin
          $display("model cycle %0d: %s pushed out of queue %0d at shared free %0d, %0d copies left, %0d of %0d cells freed",
                   now, frame_name(f.key), q, shared_free(), $countones(f.queued_mask),
                   f.cells_freed, f.cells_written);
        end
        pushout_count[q]++;
        pushouts++;
        return;
      end
      unplaced_pushouts++;
      release_ghosts(q, now, 1'b1);
    endfunction

    // EVENTS
    function bit is_view_write(int addr);
      return addr == REG_CONTROL || (addr >= REG_RESERVE && addr < REG_RESERVE + 4 * num_queues);
    endfunction

    function void apply_config(int addr, int data);
      if (tracing()) $display("model cycle %0d: write %04h with %0d", now, addr, data);
      if (is_view_write(addr) && next_write < write_cycle.size()) next_write++;
      if (addr == REG_CONTROL) pushout_enable = data[0];
      else if (addr >= REG_CLASS_LIMIT && addr < REG_CLASS_LIMIT + 4 * num_classes)
        class_limit[(addr-REG_CLASS_LIMIT)/4] = data & COUNT_MASK;
      else if (addr >= REG_RESERVE && addr < REG_RESERVE + 4 * num_queues)
        write_reserve((addr - REG_RESERVE) / 4, data & COUNT_MASK);
    endfunction

    // In tail-drop mode a write keeps what the frames in flight were admitted with. A write moves
    // its queue's raise by the change of held and replaces its shortfall.
    function void write_reserve(int q, int value);
      if (now > held_write_cycle + longint'(TRIGGER_LAG)) held_before_write = 0;
      if (held_cells() > held_before_write) held_before_write = held_cells();
      held_write_cycle = now;
      set_reserve(q, value);
      if (pushout_enable) return;
      if (arriving.size() == 0) begin
        clear_reserve_write();
        return;
      end
      foreach (arriving[i]) begin
        if (arriving[i].at_write) continue;
        arriving[i].at_write = 1'b1;
        frames_at_write++;
      end
      if (tracing()) begin
        $display("model cycle %0d: queue %0d reserve %0d, raise %0d, shortfall %0d, %0d frames in flight",
                 now, q, value, raise_total(), shortfall_total(), frames_at_write);
      end
    endfunction

    function void set_reserve(int q, int value);
      int held_before = (reserve[q] > used[q]) ? reserve[q] - used[q] : 0;
      int held_after = (value > used[q]) ? value - used[q] : 0;
      int owed_now = owed(q);
      reserve[q] = value;
      if (pushout_enable) shortfall[q] = 0;
      if (pushout_enable || arriving.size() == 0) return;
      if (raise[q] != RAISE_LIMIT) raise[q] = clamp(raise[q] + held_after - held_before, 0, RAISE_LIMIT);
      shortfall[q] = (owed_now > held_after) ? owed_now - held_after : 0;
      shortfall_written[q] = now;
    endfunction

    function void check_register(mlw_model_event event_in);
      int expected;
      int seen = event_in.data;
      string name;
      checks_done++;
      case (event_in.addr)
        REG_FREE_CELLS: begin
          name = "FREE_CELLS";
          expected = free_cells;
        end
        REG_HELD_CELLS: begin
          name = "HELD_CELLS";
          expected = held_cells();
        end
        REG_FREE_ENTRIES: begin
          name = "FREE_ENTRIES";
          expected = free_entries();
        end
        REG_HELD_ENTRIES: begin
          name = "HELD_ENTRIES";
          expected = held_entries();
        end
        REG_MAX_QUEUE: begin
          int top = key_of(exact_max(0), 0);
          if (((seen >> 16) & COUNT_MASK) != top || key_of(seen & 'h7F, 0) != top) begin
            failures.push_back($sformatf(
                               "cycle %0d: MAX_QUEUE reads queue %0d key %0d, model's largest key is %0d (queue %0d)",
                               event_in.cycle,
                               seen & 'h7F,
                               (seen >> 16) & COUNT_MASK,
                               top,
                               exact_max(
                                   0
                               )
                               ));
          end
          return;
        end
        default: return;
      endcase
      if ((seen & COUNT_MASK) != expected) begin
        failures.push_back($sformatf(
                           "cycle %0d: %s reads %0d, model expects %0d",
                           event_in.cycle,
                           name,
                           seen & COUNT_MASK,
                           expected
                           ));
      end
    endfunction

    function void egress_first(mlw_model_event event_in);
      mlw_model_frame f = frame_table.exists(event_in.frame) ? frame_table[event_in.frame] : null;
      if (f == null || !unlink(f, event_in.port)) begin
        if (follow_observed) begin
          failures.push_back($sformatf(
                             "cycle %0d: %s left port %0d but the model holds no copy of it (%s)",
                             event_in.cycle,
                             frame_name(
                                 event_in.frame
                             ),
                             event_in.port,
                             (f == null) ? "unknown" : f.note
                             ));
        end
        return;
      end
      f.copy_read[event_in.port] = 0;
      release_ghosts(queue_of(event_in.port, f.class_id), f.ended - order_margin, 1'b0);
    endfunction

    function void note_start(mlw_model_event event_in);
      port_sending[event_in.port] = 1'b1;
      start_next[event_in.port]++;
    endfunction

    function void egress_cell(mlw_model_event event_in);
      mlw_model_frame f = frame_table.exists(event_in.frame) ? frame_table[event_in.frame] : null;
      if (f == null || !f.copy_read.exists(event_in.port)) return;
      f.copy_read[event_in.port] = event_in.cell_index + 1;
      release_cells(f);
    endfunction

    function void egress_last(mlw_model_event event_in);
      mlw_model_frame f = frame_table.exists(event_in.frame) ? frame_table[event_in.frame] : null;
      port_sending[event_in.port] = 1'b0;
      if (f == null || !f.copy_read.exists(event_in.port)) return;
      f.copy_read.delete(event_in.port);
      release_cells(f);
    endfunction

    function void handle(mlw_model_event event_in);
      advance(event_in.cycle);
      case (event_in.kind)
        EV_INGRESS_CELL: begin
          if (event_in.cell_index == 0) first_cell(event_in);
          else if (frame_table.exists(event_in.frame))
            later_cell(frame_table[event_in.frame], event_in);
        end
        EV_EGRESS_FIRST: begin
          egress_first(event_in);
          note_start(event_in);
        end
        EV_EGRESS_CELL: egress_cell(event_in);
        EV_EGRESS_LAST: egress_last(event_in);
        EV_CONFIG: apply_config(event_in.addr, event_in.data);
        EV_CHECK: check_register(event_in);
        EV_RESET: begin
          reset_config();
          reset_state();
        end
        EV_PUSHOUT: pushout_event(event_in);
        default: ;
      endcase
      if (!follow_observed) run_pushout();
      else if (!pushout_events) follow_pushout();
    endfunction

    // Queues are first in, first out, and a pushout takes the head. A copy that never left was
    // stored only if a pushout of its queue came after its last cell and before the first beat of
    // a copy that was surely appended after it.
    function void find_storable(mlw_model_event log[$]);
      longint ended[longint];
      int class_of[longint];
      int dest_of[longint];
      longint sent_end[][$];
      longint sent_first[][$];
      longint pushed[][$];
      longint first_after[][$];
      sent_end = new[num_queues];
      sent_first = new[num_queues];
      pushed = new[num_queues];
      first_after = new[num_queues];
      gone_by.delete();
      gone_ports.delete();

      // Ends, departures and pushouts per queue
      foreach (log[i]) begin
        mlw_model_event e = log[i];
        case (e.kind)
          EV_INGRESS_CELL: begin
            if (e.cell_index == 0) begin
              class_of[e.frame] = e.class_id;
              dest_of[e.frame] = e.dest;
            end
            if (e.last && !e.error) ended[e.frame] = e.cycle;
          end
          EV_EGRESS_FIRST: begin
            if (ended.exists(e.frame)) begin
              int q = queue_of(e.port, class_of[e.frame]);
              sent_end[q].push_back(ended[e.frame]);
              sent_first[q].push_back(e.cycle);
            end
          end
          EV_PUSHOUT: pushed[e.queue].push_back(e.cycle);
          default: ;
        endcase
      end

      // Earliest first beat among the copies that ended at or after each position
      foreach (sent_end[q]) begin
        int order[$];
        longint best;
        order.delete();
        best = longint'(1) << 62;
        for (int i = 0; i < sent_end[q].size(); i++) order.push_back(i);
        order.sort(i) with (sent_end[q][i]);
        first_after[q] = {};
        foreach (order[i]) first_after[q].push_back(0);
        for (int i = order.size() - 1; i >= 0; i--) begin
          if (sent_first[q][order[i]] < best) best = sent_first[q][order[i]];
          first_after[q][i] = best;
        end
        sent_end[q].sort();
      end

      foreach (ended[key]) begin
        int seen = seen_mask(key);
        if (seen == 0) gone_by[key] = -1;
        gone_ports[key] = 0;
        for (int p = 0; p < num_ports; p++) begin
          int q;
          longint limit;
          int index;
          if (!dest_of[key][p] || seen[p]) continue;
          q = queue_of(p, class_of[key]);
          index = first_index_above(sent_end[q], ended[key] + longint'(order_margin));
          limit = (index < sent_end[q].size()) ? first_after[q][index] : longint'(1) << 62;
          index = first_index_above(pushed[q], limit) - 1;
          if (index < 0 || pushed[q][index] < ended[key]) continue;
          gone_ports[key] |= 1 << p;
          if (seen == 0 && pushed[q][index] > gone_by[key]) gone_by[key] = pushed[q][index];
        end
      end
    endfunction

    // First position of a sorted list that holds a value above the bound
    function int first_index_above(longint values[$], longint bound);
      int low = 0;
      int high = values.size();
      while (low < high) begin
        int middle = (low + high) / 2;
        if (values[middle] > bound) high = middle;
        else low = middle + 1;
      end
      return low;
    endfunction

    // Replay a test's events. Copies still queued at the end were never sent by the block.
    function void run(mlw_model_event log[$]);
      clear_results();
      reset_config();
      reset_state();
      now = 0;
      follow_cycle = 0;
      foreach (pushouts_left[q]) pushouts_left[q] = 0;
      foreach (log[i]) if (log[i].kind == EV_PUSHOUT) pushouts_left[log[i].queue]++;
      foreach (start_order[p]) begin
        start_order[p].delete();
        start_next[p] = 0;
      end
      foreach (log[i]) begin
        if (log[i].kind == EV_EGRESS_FIRST) start_order[log[i].port].push_back(log[i].frame);
      end
      if (pushout_events) find_storable(log);
      write_cycle.delete();
      write_queue.delete();
      write_value.delete();
      next_write = 0;
      foreach (log[i]) begin
        if (log[i].kind != EV_CONFIG || !is_view_write(log[i].addr)) continue;
        write_cycle.push_back(log[i].cycle);
        if (log[i].addr == REG_CONTROL) write_queue.push_back(-1);
        else write_queue.push_back((log[i].addr - REG_RESERVE) / 4);
        write_value.push_back(log[i].data & COUNT_MASK);
      end
      foreach (log[i]) handle(log[i]);
      foreach (queues[q]) begin
        foreach (queues[q].items[i]) begin
          if (follow_observed && !queues[q].items[i].phantom && failures.size() < 16) begin
            failures.push_back($sformatf(
                               "%s: model admits its copy for queue %0d, but the block never sent it (%s)",
                               frame_name(
                                   queues[q].items[i].key
                               ),
                               q,
                               queues[q].items[i].note
                               ));
          end
        end
      end
    endfunction

  endclass

endpackage
