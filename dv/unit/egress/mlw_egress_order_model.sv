// Read-slot order model of the egress unit, following the read order from the unit's ports.
module mlw_egress_order_model
  import mlw_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input logic clk,
    input logic rst_n,
    input bit   enable,

    // STREAMS AND PAUSE
    input logic [NUM_PORTS-1:0] m_axis_tvalid,
    input logic [NUM_PORTS-1:0] m_axis_tready,
    input logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] m_axis_tkeep,
    input logic [NUM_PORTS-1:0] m_axis_tlast,
    input logic [NUM_PORTS-1:0] egress_pause,

    // QUEUE STATE AND DEQUEUE
    input count_t [NUM_QUEUES-1:0] queue_frames,
    input logic [NUM_QUEUES-1:0] queue_head_valid,
    input logic egress_queue_dequeue_valid,
    input queue_id_t egress_queue_dequeue_queue,
    input logic queue_egress_response_valid,
    input logic queue_egress_response_done,
    input queue_id_t queue_egress_response_queue,
    input frame_desc_t queue_egress_response_frame,

    // CELL READ
    input logic egress_buffer_read_valid,
    input cell_id_t egress_buffer_read_cell,
    input cell_id_t buffer_egress_link,
    input logic buffer_egress_avoid_valid,
    input bank_id_t buffer_egress_avoid_bank
);

  localparam int unsigned PROTECTED_CLASS = NUM_CLASSES - 1;
  localparam int unsigned LATE_MARGIN = ((2 * NUM_PORTS + 5) / 4 + 1 < 6) ? (2 * NUM_PORTS + 5) / 4 + 1 : 6;  // beats
  localparam int unsigned DUE_WAIT = 12;
  localparam int unsigned START_CELLS = 2;
  localparam int unsigned PREFETCH_CELLS = 2;
  localparam int unsigned LEVELS = 5;

  // Line rate in 1/512 beat per cycle, and the sink work limit of 32 beats
  localparam int unsigned PACE_STEP = 125;
  localparam int unsigned PACE_PERIOD = 512;
  localparam int unsigned BYTE_UNITS = PACE_PERIOD / BEAT_BYTES;
  localparam int unsigned GAP_BYTES = 20;
  localparam int unsigned WORK_LIMIT = 32 * PACE_PERIOD - 1;
  localparam int unsigned SINK_BEATS = 8;

  // Late refills and due starts both belong to the top level, served oldest first
  typedef enum int {
    LEVEL_LATE      = 0,
    LEVEL_DUE       = 1,
    LEVEL_PROTECTED = 2,
    LEVEL_START     = 3,
    LEVEL_REFILL    = 4
  } level_e;

  // PORT STATE
  bit sending[NUM_PORTS];  // from the done answer to the tlast beat
  bit outstanding[NUM_PORTS];
  bit protected_frame[NUM_PORTS];
  int unsigned frame_cells[NUM_PORTS];
  int unsigned frame_beats[NUM_PORTS];
  int unsigned reads[NUM_PORTS];
  int unsigned beats_loaded[NUM_PORTS];
  int unsigned cells_held[NUM_PORTS];  // granted reads whose last beat is not loaded
  bit next_known[NUM_PORTS];
  cell_id_t next_cell[NUM_PORTS];
  bit link_due[NUM_PORTS];
  bit started[NUM_PORTS];
  int unsigned wait_run[NUM_PORTS];  // waiting cycles up to the previous one
  longint sink_work[NUM_PORTS];
  longint older_work[NUM_PORTS];
  longint pace_units[NUM_PORTS];  // pace in 1/512 beat
  bit tvalid_previous[NUM_PORTS];
  bit taken_previous[NUM_PORTS];

  // TOP-LEVEL AGE
  // A port holds a place from the decision in which its read first belongs to the top level. A
  // granted first start takes a new place behind every other port, and other grants give the
  // place up. Places taken in one decision are ordered by port index.
  bit member[NUM_PORTS];
  longint place[NUM_PORTS];
  longint next_place;

  // DECISION
  int unsigned pointer;  // of the lower levels
  bit decided;
  int expected_port;
  level_e expected_level;
  bit candidate[NUM_PORTS];
  level_e candidate_level[NUM_PORTS];
  cell_id_t candidate_cell[NUM_PORTS];

  // RESULTS
  int unsigned errors = 0;
  string first_error = "";
  longint decisions = 0;
  longint level_wins[LEVELS];
  longint level_passed[LEVELS];  // a candidate of this level lost to a higher level
  longint top_mixed = 0;  // a late refill lost to a due start or the other way round
  longint top_wait_max = 0;  // decisions from a top-level read's first decision to its read
  longint top_passed_max = 0;
  longint top_blocked_max = 0;  // decisions in that wait that the forced bank kept it out of
  longint late_top_wait_max = 0;  // the same for late refills alone
  longint worst_decisions = 0;  // many late refills and due starts waiting, one held by the bank
  localparam int unsigned WORST_LATE = (NUM_PORTS + 3) / 4;
  localparam int unsigned WORST_DUE = (NUM_PORTS + 3) / 4;
  longint top_since[NUM_PORTS];
  int unsigned top_passed[NUM_PORTS];
  int unsigned top_blocked[NUM_PORTS];
  longint late_wait_max = 0;  // cycles from a late refill's first decision to its read
  longint late_since[NUM_PORTS];
  int unsigned late_passed[NUM_PORTS];  // reads served while the late refill waited
  int unsigned late_passed_max = 0;
  longint now = 0;

  function automatic void model_error(string message);
    if (errors == 0) begin
      first_error = message;
    end
    errors++;
    $display("[%0t] read-order model %0dx%0d: %s", $time, NUM_PORTS, NUM_CLASSES, message);
  endfunction

  function automatic string level_name(level_e level);
    case (level)
      LEVEL_LATE:      return "late refill";
      LEVEL_DUE:       return "due start";
      LEVEL_PROTECTED: return "protected start";
      LEVEL_START:     return "start";
      default:         return "refill";
    endcase
  endfunction

  function automatic string candidate_list();
    string text;
    text = "";
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (candidate[p]) begin
        text = {text, $sformatf(" %0d:%s", p, level_name(candidate_level[p]))};
      end
    end
    return text;
  endfunction

  function automatic void forget();
    pointer = 0;
    decided = 1'b0;
    next_place = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      sending[p] = 1'b0;
      outstanding[p] = 1'b0;
      protected_frame[p] = 1'b0;
      frame_cells[p] = 0;
      frame_beats[p] = 0;
      reads[p] = 0;
      beats_loaded[p] = 0;
      cells_held[p] = 0;
      next_known[p] = 1'b0;
      next_cell[p] = '0;
      link_due[p] = 1'b0;
      started[p] = 1'b0;
      wait_run[p] = 0;
      sink_work[p] = 0;
      older_work[p] = 0;
      pace_units[p] = 0;
      candidate[p] = 1'b0;
      late_since[p] = -1;
      late_passed[p] = 0;
      member[p] = 1'b0;
      place[p] = 0;
      top_since[p] = -1;
      top_passed[p] = 0;
      top_blocked[p] = 0;
      tvalid_previous[p] = 1'b0;
      taken_previous[p] = 1'b0;
    end
  endfunction

  initial begin
    forget();
    for (int unsigned l = 0; l < LEVELS; l++) begin
      level_wins[l]   = 0;
      level_passed[l] = 0;
    end
  end

  function automatic int level_rank(level_e level);
    return (level <= LEVEL_DUE) ? 0 : int'(level) - 1;
  endfunction

  function automatic bit has_choice(int unsigned port);
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (queue_frames[port*NUM_CLASSES+c] != 0 && queue_head_valid[port*NUM_CLASSES+c]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Every value below is sampled before the edge, so it is the value of the cycle that ends.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forget();
    end else if (enable) begin
      bit waiting[NUM_PORTS];
      bit answered[NUM_PORTS];
      int read_port;

      // BEATS LOADED BY THE LAST EDGE
      // A beat is new when tvalid was low or the beat before was taken. The cell it ends leaves
      // the prefetch count at the same edge.
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (m_axis_tvalid[p] && (!tvalid_previous[p] || taken_previous[p])) begin
          beats_loaded[p]++;
          started[p] = 1'b1;
          if ((beats_loaded[p] % BEATS_PER_CELL) == 0 || beats_loaded[p] == frame_beats[p]) begin
            if (cells_held[p] == 0) begin
              model_error($sformatf("port %0d loaded a beat with no cell held", p));
            end else begin
              cells_held[p]--;
            end
          end
        end
      end

      // READ OF THIS CYCLE AGAINST THE LAST DECISION
      read_port = -1;
      if (egress_buffer_read_valid) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          if (decided && candidate[p] && candidate_cell[p] == egress_buffer_read_cell
              && (read_port < 0 || int'(p) == expected_port)) begin
            read_port = int'(p);
          end
        end
      end
      if (decided) begin
        if (egress_buffer_read_valid && read_port < 0) begin
          model_error($sformatf(
                      "read of cell %0d that no candidate port was waiting for:%s",
                      egress_buffer_read_cell,
                      candidate_list()
                      ));
        end else if (!egress_buffer_read_valid && expected_port >= 0) begin
          model_error($sformatf(
                      "no read while port %0d (%s) was a candidate:%s",
                      expected_port,
                      level_name(
                          expected_level
                      ),
                      candidate_list()
                      ));
        end else if (read_port != expected_port) begin
          model_error($sformatf(
                      "read slot served port %0d (%s) where the order serves port %0d (%s):%s",
                      read_port,
                      level_name(
                          candidate_level[read_port]
                      ),
                      expected_port,
                      level_name(
                          expected_level
                      ),
                      candidate_list()
                      ));
        end
        if (read_port >= 0) begin
          decisions++;
          level_wins[candidate_level[read_port]]++;
          for (int unsigned p = 0; p < NUM_PORTS; p++) begin
            if (candidate[p] && level_rank(candidate_level[p]) > level_rank(candidate_level[read_port])) begin
              level_passed[candidate_level[p]]++;
            end
            if (candidate[p] && level_rank(candidate_level[p]) == 0
                && level_rank(candidate_level[read_port]) == 0
                && candidate_level[p] != candidate_level[read_port]) begin
              top_mixed++;
            end
          end
        end
      end
      if (read_port >= 0) begin
        if (late_since[read_port] >= 0) begin
          if (now - late_since[read_port] > late_wait_max) begin
            late_wait_max = now - late_since[read_port];
          end
          if (late_passed[read_port] > late_passed_max) begin
            late_passed_max = late_passed[read_port];
          end
          late_since[read_port]  = -1;
          late_passed[read_port] = 0;
        end
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          if (late_since[p] >= 0 && int'(p) != read_port) begin
            late_passed[p]++;
          end
        end
        // A top-level read is passed at most once by every other port, and once more for each
        // decision in which the forced bank keeps it out.
        if (top_since[read_port] >= 0) begin
          if (now - top_since[read_port] > top_wait_max) begin
            top_wait_max = now - top_since[read_port];
          end
          if (candidate_level[read_port] == LEVEL_LATE
              && now - top_since[read_port] > late_top_wait_max) begin
            late_top_wait_max = now - top_since[read_port];
          end
          if (top_passed[read_port] > top_passed_max) begin
            top_passed_max = top_passed[read_port];
          end
          if (top_blocked[read_port] > top_blocked_max) begin
            top_blocked_max = top_blocked[read_port];
          end
          top_since[read_port] = -1;
          top_passed[read_port] = 0;
          top_blocked[read_port] = 0;
        end
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          if (top_since[p] >= 0 && int'(p) != read_port) begin
            top_passed[p]++;
            if (top_passed[p] > NUM_PORTS - 1 + top_blocked[p]) begin
              model_error($sformatf(
                          "port %0d (%s) was passed %0d times at the top level, %0d of them in forced-bank decisions",
                          p,
                          level_name(
                              candidate_level[p]
                          ),
                          top_passed[p],
                          top_blocked[p]
                          ));
            end
          end
        end
        if (level_rank(candidate_level[read_port]) != 0) begin
          pointer = (int'(read_port) + 1) % NUM_PORTS;
        end
        reads[read_port]++;
        cells_held[read_port]++;
        next_known[read_port] = 1'b0;
        link_due[read_port]   = 1'b1;
      end

      // DEQUEUE REQUESTS AND ANSWERS
      if (egress_queue_dequeue_valid) begin
        outstanding[int'(egress_queue_dequeue_queue)/NUM_CLASSES] = 1'b1;
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        answered[p] = 1'b0;
      end
      if (queue_egress_response_valid) begin
        int unsigned p;
        p = int'(queue_egress_response_queue) / NUM_CLASSES;
        outstanding[p] = 1'b1;
        if (queue_egress_response_done) begin
          answered[p] = 1'b1;
          sending[p] = 1'b1;
          started[p] = 1'b0;
          protected_frame[p] = (int'(queue_egress_response_queue) % NUM_CLASSES == PROTECTED_CLASS);
          frame_cells[p] = int'(queue_egress_response_frame.cells);
          frame_beats[p] = (int'(queue_egress_response_frame.bytes) + BEAT_BYTES - 1) / BEAT_BYTES;
          reads[p] = 0;
          beats_loaded[p] = 0;
          next_cell[p] = queue_egress_response_frame.frame;
          next_known[p] = 1'b1;
          link_due[p] = 1'b0;
        end
      end

      // WAIT
      // A port waits from the cycle after its tlast, or while idle and unpaused with a frame
      // to choose, until its first beat is loaded.
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        waiting[p] = outstanding[p] || (sending[p] && !started[p]) ||
            (!sending[p] && has_choice(p) && !egress_pause[p]);
      end

      // DECISION FOR THE READ OF THE NEXT CYCLE
      decided = 1'b1;
      expected_port = -1;
      expected_level = LEVEL_REFILL;
      begin
        bit ready[NUM_PORTS];
        bit top[NUM_PORTS];
        longint order[NUM_PORTS];
        longint oldest;
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          ready[p] = next_known[p] && (reads[p] < frame_cells[p]) && (cells_held[p] < PREFETCH_CELLS);
          candidate[p] = ready[p]
              && !(buffer_egress_avoid_valid && cell_bank(next_cell[p]) == buffer_egress_avoid_bank);
          candidate_cell[p] = next_cell[p];
          if (reads[p] < START_CELLS) begin
            if (wait_run[p] >= DUE_WAIT) begin
              candidate_level[p] = LEVEL_DUE;
            end else if (protected_frame[p]) begin
              candidate_level[p] = LEVEL_PROTECTED;
            end else begin
              candidate_level[p] = LEVEL_START;
            end
          end else if (started[p] && longint'(reads[p] * BEATS_PER_CELL)
                       < pace_units[p] / PACE_PERIOD + LATE_MARGIN) begin
            candidate_level[p] = LEVEL_LATE;
          end else begin
            candidate_level[p] = LEVEL_REFILL;
          end
          top[p] = ready[p] && level_rank(candidate_level[p]) == 0;
          if (candidate[p] && candidate_level[p] == LEVEL_LATE && late_since[p] < 0) begin
            late_since[p] = now;
          end
          if (top[p] && top_since[p] < 0) begin
            top_since[p] = now;
          end
          if (top[p] && !candidate[p]) begin
            top_blocked[p]++;
          end
          if (candidate[p] && level_rank(candidate_level[p]) < level_rank(expected_level)) begin
            expected_level = candidate_level[p];
          end
        end

        begin
          int unsigned late_waiting;
          int unsigned due_waiting;
          bit late_held;
          late_waiting = 0;
          due_waiting = 0;
          late_held = 1'b0;
          for (int unsigned p = 0; p < NUM_PORTS; p++) begin
            if (top[p] && candidate_level[p] == LEVEL_LATE) begin
              late_waiting++;
              late_held |= !candidate[p];
            end
            if (top[p] && candidate_level[p] == LEVEL_DUE) begin
              due_waiting++;
            end
          end
          if (late_waiting >= WORST_LATE && due_waiting >= WORST_DUE && late_held) begin
            worst_decisions++;
          end
        end

        // Top level: the oldest place wins, and a port arriving now is younger than every port
        // that holds one.
        oldest = -1;
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          order[p] = member[p] ? place[p] : next_place + p;
          if (candidate[p] && top[p] && (oldest < 0 || order[p] < oldest)) begin
            oldest = order[p];
            expected_port = int'(p);
            expected_level = candidate_level[p];
          end
        end

        // Lower levels: round robin from the pointer within the highest level that has a read
        if (expected_port < 0) begin
          for (int unsigned offset = 0; offset < NUM_PORTS; offset++) begin
            int unsigned p;
            p = (pointer + offset) % NUM_PORTS;
            if (expected_port < 0 && candidate[p] && candidate_level[p] == expected_level) begin
              expected_port = int'(p);
            end
          end
        end

        // Places after this decision
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          if (top[p] && !member[p]) begin
            member[p] = 1'b1;
            place[p]  = next_place + p;
          end
        end
        next_place += NUM_PORTS;
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          bit pending_second;
          pending_second = (reads[p] == 1) && (frame_cells[p] >= START_CELLS);
          if (int'(p) == expected_port && top[p]) begin
            if (reads[p] == 0 && frame_cells[p] >= START_CELLS) begin
              place[p] = next_place;
              next_place++;
            end else begin
              member[p] = 1'b0;
            end
          end else if (member[p] && !top[p] && !pending_second) begin
            member[p] = 1'b0;
          end
        end
      end

      // STATE OF THE NEXT CYCLE
      now++;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        longint taken_bytes;
        longint drained;
        wait_run[p] = waiting[p] ? wait_run[p] + 1 : 0;
        if (link_due[p] && int'(p) != read_port) begin
          link_due[p]   = 1'b0;
          next_cell[p]  = buffer_egress_link;
          next_known[p] = (reads[p] < frame_cells[p]);
        end

        // Sink work drains at line rate and takes every accepted byte, with the gap at tlast.
        taken_bytes = 0;
        if (m_axis_tvalid[p] && m_axis_tready[p]) begin
          taken_bytes = m_axis_tlast[p] ? $countones(m_axis_tkeep[p]) + GAP_BYTES : BEAT_BYTES;
        end
        drained = (sink_work[p] > PACE_STEP) ? sink_work[p] - PACE_STEP : 0;
        if (answered[p]) begin
          older_work[p] = drained;
          pace_units[p] = SINK_BEATS * PACE_PERIOD;
        end else begin
          if (started[p] && older_work[p] == 0) begin
            pace_units[p] += PACE_STEP;
          end
          older_work[p] = (older_work[p] > PACE_STEP) ? older_work[p] - PACE_STEP : 0;
        end
        sink_work[p] = drained + taken_bytes * BYTE_UNITS;
        if (sink_work[p] > WORK_LIMIT) begin
          sink_work[p] = WORK_LIMIT;
        end

        if (queue_egress_response_valid && int'(queue_egress_response_queue) / NUM_CLASSES == p) begin
          outstanding[p] = 1'b0;
        end
        if (m_axis_tvalid[p] && m_axis_tready[p] && m_axis_tlast[p]) begin
          sending[p] = 1'b0;
        end
        tvalid_previous[p] = m_axis_tvalid[p];
        taken_previous[p]  = m_axis_tvalid[p] && m_axis_tready[p];
      end
    end
  end

endmodule
