package mlw_multicast_pkg;

  import mlw_tb_pkg::*;

  typedef enum int {
    FANOUT_OFF,
    FANOUT_BROADCAST,
    FANOUT_RANDOM,
    FANOUT_COUNT,
    FANOUT_FIXED
  } mlw_fanout_e;

  // What one ingress port sends
  class mlw_port_profile;
    mlw_fanout_e fanout = FANOUT_OFF;
    int copies = 2;  // FANOUT_COUNT
    int mask;  // FANOUT_FIXED
    int min_length = 64;
    int max_length = 2000;
    int lowest_class = 0;
    int highest_class = 6;
    int load_percent = 100;
    int frames_left = -1;  // no limit when negative
  endclass

  // Keeps the directed queue of every active port topped up, so the MACs send these frames
  // ahead of the generic generator, which stays stopped.
  class mlw_multicast_source;
    int num_ports;
    bit running;
    int frames_made;
    mlw_port_profile profile[];
    mlw_random rng[];

    function new(int ports, int seed);
      num_ports = ports;
      profile = new[ports];
      rng = new[ports];
      foreach (profile[p]) begin
        profile[p] = new();
        rng[p] = new(longint'(seed) * 7919 + longint'(p) + 31);
      end
    endfunction

    function void set_all(mlw_fanout_e fanout, int min_length, int max_length, int lowest_class,
                          int highest_class);
      foreach (profile[p]) begin
        profile[p].fanout = fanout;
        profile[p].min_length = min_length;
        profile[p].max_length = max_length;
        profile[p].lowest_class = lowest_class;
        profile[p].highest_class = highest_class;
      end
    endfunction

    function int all_ports();
      return int'((64'd1 << num_ports) - 1);
    endfunction

    function int pick_dest(int port);
      mlw_port_profile s = profile[port];
      int dest = 0;
      case (s.fanout)
        FANOUT_BROADCAST: dest = all_ports();
        FANOUT_RANDOM: while ($countones(dest) < 2) dest = int'(rng[port].next32()) & all_ports();
        FANOUT_COUNT: begin
          while ($countones(dest) < s.copies) dest |= 1 << rng[port].range(0, num_ports - 1);
        end
        default: dest = s.mask;
      endcase
      return dest;
    endfunction

    function mlw_frame next(int port);
      mlw_port_profile s = profile[port];
      mlw_frame f;
      f = traffic.make_frame(
          port,
          rng[port].range(
              s.min_length, s.max_length
          ),
          rng[port].range(
              s.lowest_class, s.highest_class
          ),
          pick_dest(
              port)
      );
      if (s.load_percent < 100) begin
        f.gap_bytes = (f.length + WIRE_OVERHEAD_BYTES) * (100 - s.load_percent) / s.load_percent;
      end
      return f;
    endfunction

    function void refill();
      if (!running) return;
      foreach (profile[p]) begin
        while (profile[p].fanout != FANOUT_OFF && profile[p].frames_left != 0 &&
               traffic.directed[p].items.size() < 2) begin
          traffic.add_directed(next(p));
          frames_made++;
          if (profile[p].frames_left > 0) profile[p].frames_left--;
        end
      end
    endfunction

    function bit exhausted();
      foreach (profile[p])
      if (profile[p].fanout != FANOUT_OFF && profile[p].frames_left != 0) return 0;
      return 1;
    endfunction

    function void clear_queues();
      foreach (traffic.directed[p]) traffic.directed[p].items.delete();
    endfunction
  endclass

endpackage
