// Payload, scenario settings and records of the egress unit testbench.
package mlw_egress_tb_pkg;

  import mlw_pkg::*;

  typedef enum int {
    SINK_READY,
    SINK_RANDOM,
    SINK_MAC
  } sink_mode_e;

  typedef struct {
    int         cycles;
    sink_mode_e sink_mode;
    int         ready_percent;
    int         pause_per_mille;      // chance per cycle that a port's pause toggles
    int         pushout_percent;
    int         cancel_percent;       // pushouts aimed at the queue being chosen
    int         avoid_percent;
    int         bubble_percent;
    int         multicast_percent;
    int         protected_per_mille;  // chance per cycle of a new protected frame
    int         min_bytes;
    int         fixed_bytes;          // every frame this long when set
    int         max_bytes;
    int         backlog;              // frames kept in each lower-class queue
    int         size_step;            // most frames a multiple of this many bytes when set
    int         toggle_cycles;        // mean cycles between backlog on and off per lower queue
    int         resets;
    bit         spread_quanta;
    bit         near_quanta;          // quanta of 2,048 to 3,072 bytes, multiples of 512
    bit         check_shares;
    bit         check_gap;
    int         gap_bound;            // cycles from tlast to the next first beat
    bit         check_protected;
    bit         check_drr;
    bit         turnover;             // every port held at tlast, then all released together
    bit         turnover_protected;   // short protected frames for half the ports after a release
    bit         check_order;          // every read-slot grant against the read order
    bit         class_sizes;          // long frames in even classes, short ones in odd classes
    bit         late_margin;          // long protected frames on port 0 against mass overdue starts
    bit         worst_window;         // refills in a forced bank against piled-up starts
  } scenario_t;

  // One frame copy waiting for its append
  typedef struct {
    queue_id_t   queue;
    frame_desc_t frame;
    int unsigned uid;
  } copy_t;

  // One dequeued copy expected on a port
  typedef struct {
    int unsigned uid;
    int unsigned bytes;
    int unsigned queue;
    longint choice_cycle;
  } expected_t;

  // PROTECTED-CLASS AND GAP BOUNDS
  localparam int unsigned GAP_BOUND = 24;
  localparam int unsigned SINK_GAP_BOUND = 43;  // eight beats, preamble and gap at line rate
  localparam int unsigned PROTECTED_BOUND = 64;
  localparam real SHARE_BOUND = 3.0;  // rounds, for quanta of at least one maximum frame

  // SINK PACING
  // A 1 Gb/s MAC drains one beat every 4.096 cycles of 64 MHz, and a frame costs another 20 byte
  // times of preamble and gap.
  localparam int unsigned MAC_CREDIT_PER_CYCLE = 1000;
  localparam int unsigned MAC_BEAT_COST = 4096;
  localparam int unsigned MAC_GAP_COST = 10240;
  localparam int unsigned MAC_FIFO_BEATS = 8;

  function automatic logic [7:0] payload_byte(int unsigned uid, int unsigned index);
    logic [31:0] mix;
    mix = uid * 32'h9E37_79B1 + index * 32'h85EB_CA6B + 32'h1234_5678;
    mix = mix ^ (mix >> 15);
    mix = mix * 32'h2C1B_3C6D;
    mix = mix ^ (mix >> 12);
    return mix[7:0];
  endfunction

  function automatic scenario_t scenario_for(string name, output bit known);
    scenario_t s;
    known = 1'b1;
    s.cycles = 20000;
    s.sink_mode = SINK_READY;
    s.ready_percent = 100;
    s.pause_per_mille = 0;
    s.pushout_percent = 0;
    s.cancel_percent = 0;
    s.avoid_percent = 0;
    s.fixed_bytes = 0;
    s.bubble_percent = 50;
    s.multicast_percent = 0;
    s.protected_per_mille = 0;
    s.min_bytes = 64;
    s.max_bytes = 2048;
    s.backlog = 2;
    s.size_step = 0;
    s.toggle_cycles = 0;
    s.resets = 0;
    s.spread_quanta = 1'b0;
    s.near_quanta = 1'b0;
    s.check_drr = 1'b0;
    s.check_shares = 1'b0;
    s.check_gap = 1'b0;
    s.gap_bound = GAP_BOUND;
    s.check_protected = 1'b0;
    s.turnover = 1'b0;
    s.turnover_protected = 1'b0;
    s.check_order = 1'b0;
    s.class_sizes = 1'b0;
    s.late_margin = 1'b0;
    s.worst_window = 1'b0;
    case (name)
      "egress_smoke": begin
        s.cycles = 4000;
        s.bubble_percent = 0;
        s.min_bytes = 1;
        s.max_bytes = 300;
        s.backlog = 1;
        s.protected_per_mille = 3;
      end
      "egress_random": begin
        s.cycles = 30000;
        s.sink_mode = SINK_RANDOM;
        s.ready_percent = 70;
        s.pause_per_mille = 5;
        s.pushout_percent = 4;
        s.cancel_percent = 20;
        s.avoid_percent = 20;
        s.multicast_percent = 25;
        s.protected_per_mille = 3;
        s.min_bytes = 1;
        s.backlog = 3;
        s.spread_quanta = 1'b1;
      end
      "egress_drr": begin
        s.cycles = 40000;
        s.avoid_percent = 5;
        s.max_bytes = 1500;
        s.spread_quanta = 1'b1;
        s.check_shares = 1'b1;
      end
      "egress_drr_rule": begin
        s.cycles = 200000;
        s.bubble_percent = 30;
        s.avoid_percent = 5;
        s.protected_per_mille = 1;
        s.min_bytes = 512;
        s.max_bytes = 2048;
        s.size_step = 512;
        s.backlog = 3;
        s.toggle_cycles = 3000;
        s.near_quanta = 1'b1;
        s.check_drr = 1'b1;
      end
      "egress_priority": begin
        s.cycles = 40000;
        s.avoid_percent = 5;
        s.protected_per_mille = 4;
        s.check_protected = 1'b1;
        s.check_gap = 1'b1;
        s.gap_bound = SINK_GAP_BOUND;
      end
      "egress_line_rate": begin
        s.cycles = 60000;
        s.sink_mode = SINK_MAC;
        s.max_bytes = 2000;
        s.protected_per_mille = 2;
        s.check_gap = 1'b1;
      end
      "egress_burst": begin
        s.cycles = 20000;
        s.fixed_bytes = 128;
        s.bubble_percent = 0;
        s.check_gap = 1'b1;
      end
      "egress_turnover": begin
        s.cycles = 30000;
        s.sink_mode = SINK_MAC;
        s.bubble_percent = 0;
        s.fixed_bytes = 384;
        s.turnover = 1'b1;
        s.check_protected = 1'b1;
        s.check_gap = 1'b1;
        s.gap_bound = SINK_GAP_BOUND;
      end
      "egress_turnover_mixed": begin
        s.cycles = 40000;
        s.sink_mode = SINK_MAC;
        s.bubble_percent = 0;
        s.min_bytes = 129;
        s.turnover = 1'b1;
        s.check_protected = 1'b1;
        s.check_gap = 1'b1;
        s.gap_bound = SINK_GAP_BOUND;
      end
      "egress_turnover_protected": begin
        s.cycles = 40000;
        s.sink_mode = SINK_MAC;
        s.bubble_percent = 0;
        s.min_bytes = 129;
        s.turnover = 1'b1;
        s.turnover_protected = 1'b1;
        s.check_protected = 1'b1;
        s.check_gap = 1'b1;
        s.gap_bound = SINK_GAP_BOUND;
      end
      "egress_read_order": begin
        s.cycles = 80000;
        s.sink_mode = SINK_MAC;
        s.bubble_percent = 0;
        s.min_bytes = 129;
        s.max_bytes = 1024;
        s.turnover = 1'b1;
        s.turnover_protected = 1'b1;
        s.check_protected = 1'b1;
        s.check_gap = 1'b1;
        s.gap_bound = SINK_GAP_BOUND;
        s.cancel_percent = 20;
        s.avoid_percent = 5;
        s.check_order = 1'b1;
      end
      "egress_sink_pace": begin
        s.cycles = 40000;
        s.sink_mode = SINK_MAC;
        s.bubble_percent = 0;
        s.min_bytes = 65;
        s.class_sizes = 1'b1;
        s.protected_per_mille = 2;
        s.check_protected = 1'b1;
        s.check_gap = 1'b1;
        s.gap_bound = SINK_GAP_BOUND;
        s.check_order = 1'b1;
      end
      "egress_late_margin": begin
        s.cycles = 30000;
        s.sink_mode = SINK_MAC;
        s.bubble_percent = 0;
        s.min_bytes = 65;
        s.backlog = 4;
        s.late_margin = 1'b1;
        s.check_order = 1'b1;
      end
      "egress_worst_window": begin
        s.cycles = 120000;
        s.sink_mode = SINK_MAC;
        s.bubble_percent = 0;
        s.min_bytes = 129;
        s.max_bytes = 512;
        s.backlog = 6;
        s.turnover = 1'b1;
        s.check_protected = 1'b1;
        s.check_gap = 1'b1;
        s.gap_bound = SINK_GAP_BOUND;
        s.check_order = 1'b1;
        s.worst_window = 1'b1;
      end
      "egress_pause": begin
        s.cycles = 30000;
        s.sink_mode = SINK_RANDOM;
        s.ready_percent = 80;
        s.pause_per_mille = 40;
        s.pushout_percent = 10;
        s.cancel_percent = 30;
        s.avoid_percent = 10;
        s.protected_per_mille = 3;
        s.min_bytes = 1;
      end
      "egress_reset": begin
        s.cycles = 30000;
        s.sink_mode = SINK_RANDOM;
        s.ready_percent = 80;
        s.pause_per_mille = 5;
        s.pushout_percent = 4;
        s.cancel_percent = 10;
        s.avoid_percent = 10;
        s.multicast_percent = 20;
        s.protected_per_mille = 3;
        s.min_bytes = 1;
        s.resets = 3;
      end
      default: known = 1'b0;
    endcase
    return s;
  endfunction

endpackage
