// Transmission selection and frame forwarding to the express and preemptable MACs.
module mlw_tas_transmit
  import mlw_tas_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 8,
    localparam int unsigned CLASS_W = $clog2(NUM_CLASSES)
) (
    input logic clk,
    input logic rst_n,

    // CLASS QUEUES
    input logic [NUM_CLASSES-1:0] s_axis_tvalid,
    output logic [NUM_CLASSES-1:0] s_axis_tready,
    input logic [NUM_CLASSES-1:0][BEAT_W-1:0] s_axis_tdata,
    input logic [NUM_CLASSES-1:0][KEEP_W-1:0] s_axis_tkeep,
    input logic [NUM_CLASSES-1:0] s_axis_tlast,
    input logic [NUM_CLASSES-1:0][LENGTH_W-1:0] s_axis_tuser,

    // MACS (0 express, 1 preemptable)
    output logic [1:0] mac_tvalid,
    input logic [1:0] mac_tready,
    output logic [1:0][BEAT_W-1:0] mac_tdata,
    output logic [1:0][KEEP_W-1:0] mac_tkeep,
    output logic [1:0] mac_tlast,

    // SCHEDULE
    input gates_t schedule_transmit_gates_s3,
    input open_t [NUM_CLASSES-1:0] schedule_transmit_open_s3,
    input logic schedule_transmit_blocked_s3,
    input logic schedule_transmit_hold_close_s3,
    input logic preempt_hold,

    // CONFIGURATION
    input gates_t csr_frame_preemption,
    input logic   csr_preemption_enable,

    // STATISTICS EVENTS
    output logic [NUM_CLASSES-1:0] transmit_csr_frame,
    output logic [NUM_CLASSES-1:0] transmit_csr_guard_wait,
    output logic [NUM_CLASSES-1:0] transmit_csr_length_mismatch
);

  localparam int unsigned NUM_MACS = 2;
  localparam int unsigned MAC_PREEMPTABLE = 1;
  localparam logic [BYTES_W-1:0] BYTES_MAX = '1;
  localparam int unsigned BUSY_W = TIME_W + 3;  // eighths of a nanosecond, the range of time_ns
  localparam int unsigned BUSY_NS_W = OPEN_W + 1;  // compared busy time, saturated
  localparam int unsigned ADDED_W = WIRE_W + 4;  // eighths of two wire times
  localparam int unsigned UPPER_W = BUSY_W - ADDED_W;
  localparam logic [BUSY_W-1:0] EIGHTHS_PER_CYCLE = BUSY_W'(125);  // 15.625 ns at 64 MHz

  typedef struct packed {
    logic busy;
    logic [CLASS_W-1:0] class_id;
    logic [LENGTH_W-1:0] length;  // tuser length of the frame in progress
    logic [BYTES_W-1:0] bytes;  // bytes taken so far, saturated
  } mac_state_t;

  mac_state_t [NUM_MACS-1:0] mac;

  // LINK BUSY TIME
  // Wire time still owed by started frames, counted down in clock cycles. A start adds its wire
  // time after the cycle's own fall, so its first fall is in the cycle after the start. Without
  // preemption both MACs share one link, kept in entry 0.
  logic [NUM_MACS-1:0][BUSY_W-1:0] link_busy;
  logic [NUM_MACS-1:0][BUSY_NS_W-1:0] link_busy_ns;
  logic [NUM_MACS-1:0] link_of_mac;

  assign link_of_mac = {csr_preemption_enable, 1'b0};

  // Every limited open time is below 2^OPEN_W ns, so a busy time saturated above it refuses the
  // same frames as the whole value and keeps the wide register out of the guard band compare.
  always_comb begin
    for (int link = 0; link < NUM_MACS; link++) begin
      logic [BUSY_NS_W:0] rounded;
      rounded = (BUSY_NS_W + 1)'(link_busy[link][BUSY_NS_W+2:3]) +
          (BUSY_NS_W + 1)'(link_busy[link][2:0] != '0);
      link_busy_ns[link] = (link_busy[link][BUSY_W-1:BUSY_NS_W+3] != '0 || rounded[BUSY_NS_W]) ?
          '1 : rounded[BUSY_NS_W-1:0];
    end
  end

  // CLASS STATE
  logic [NUM_CLASSES-1:0] in_progress;
  logic [NUM_CLASSES-1:0] offered;
  logic [NUM_CLASSES-1:0] guard_ok;
  logic [NUM_CLASSES-1:0] eligible;
  logic [NUM_CLASSES-1:0] preemptable;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      wire_t needed;
      open_t limit;

      in_progress[class_index] = 1'b0;
      for (int mac_index = 0; mac_index < NUM_MACS; mac_index++) begin
        if (mac[mac_index].busy && mac[mac_index].class_id == CLASS_W'(class_index)) begin
          in_progress[class_index] = 1'b1;
        end
      end

      preemptable[class_index] = csr_frame_preemption[class_index];
      needed = wire_time(s_axis_tuser[class_index]);
      limit = schedule_transmit_open_s3[class_index];
      guard_ok[class_index] = (preemptable[class_index] && csr_preemption_enable &&
          schedule_transmit_hold_close_s3) || limit == OPEN_MAX ||
          (BUSY_NS_W + 1)'(needed) +
          (BUSY_NS_W + 1)'(link_busy_ns[link_of_mac[preemptable[class_index]]]) <=
          (BUSY_NS_W + 1)'(limit);
      offered[class_index] = s_axis_tvalid[class_index] && !in_progress[class_index];
      eligible[class_index] = offered[class_index] && schedule_transmit_gates_s3[class_index] &&
          guard_ok[class_index] && !schedule_transmit_blocked_s3 &&
          !(preemptable[class_index] && preempt_hold);
    end
  end

  // FIRST CYCLE AFTER RESET
  // The synchronized reset is released one cycle before the block leaves reset, so a start
  // decided in that cycle would show its first beat in the first cycle after reset.
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // SELECTION
  // Strict priority, highest class first, among the classes of each MAC.
  logic [NUM_MACS-1:0] start;
  logic [NUM_MACS-1:0][CLASS_W-1:0] winner;
  logic [NUM_MACS-1:0][NUM_CLASSES-1:0] candidates;

  always_comb begin
    for (int mac_index = 0; mac_index < NUM_MACS; mac_index++) begin
      candidates[mac_index] = (mac_index == MAC_PREEMPTABLE) ?
          eligible & preemptable : eligible & ~preemptable;
      start[mac_index] = running && !mac[mac_index].busy && |candidates[mac_index];
      if (mac_index == MAC_PREEMPTABLE && !csr_preemption_enable && start[0]) begin
        start[mac_index] = 1'b0;
      end
      winner[mac_index] = '0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (candidates[mac_index][class_index]) begin
          winner[mac_index] = CLASS_W'(class_index);
        end
      end
    end
  end

  // FORWARDING
  logic [NUM_MACS-1:0] beat_taken;
  logic [NUM_MACS-1:0] last_taken;
  logic [NUM_MACS-1:0][BYTES_W-1:0] bytes_after;

  always_comb begin
    s_axis_tready = '0;
    for (int mac_index = 0; mac_index < NUM_MACS; mac_index++) begin
      logic [3:0] beat_bytes;

      mac_tvalid[mac_index] = mac[mac_index].busy && s_axis_tvalid[mac[mac_index].class_id];
      mac_tdata[mac_index]  = s_axis_tdata[mac[mac_index].class_id];
      mac_tkeep[mac_index]  = s_axis_tkeep[mac[mac_index].class_id];
      mac_tlast[mac_index]  = s_axis_tlast[mac[mac_index].class_id];
      if (mac[mac_index].busy) begin
        s_axis_tready[mac[mac_index].class_id] = mac_tready[mac_index];
      end
      beat_taken[mac_index] = mac_tvalid[mac_index] && mac_tready[mac_index];
      last_taken[mac_index] = beat_taken[mac_index] && mac_tlast[mac_index];

      beat_bytes = '0;
      for (int byte_index = 0; byte_index < KEEP_W; byte_index++) begin
        beat_bytes = beat_bytes + 4'(mac_tkeep[mac_index][byte_index]);
      end
      bytes_after[mac_index] = (mac[mac_index].bytes > BYTES_MAX - BYTES_W'(beat_bytes)) ?
          BYTES_MAX : mac[mac_index].bytes + BYTES_W'(beat_bytes);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac <= '0;
    end else begin
      for (int mac_index = 0; mac_index < NUM_MACS; mac_index++) begin
        if (start[mac_index]) begin
          mac[mac_index].busy <= 1'b1;
          mac[mac_index].class_id <= winner[mac_index];
          mac[mac_index].length <= s_axis_tuser[winner[mac_index]];
          mac[mac_index].bytes <= '0;
        end else if (beat_taken[mac_index]) begin
          mac[mac_index].bytes <= bytes_after[mac_index];
          if (last_taken[mac_index]) begin
            mac[mac_index].busy <= 1'b0;
          end
        end
      end
    end
  end

  // BUSY TIME UPDATE
  // The fall and the upper increment use the register alone. The late wire time of a start is
  // added to the low ADDED_W bits only, and their carry selects the upper bits, which keeps the
  // wide register off the start path.
  logic [NUM_MACS-1:0][ BUSY_W-1:0] link_fallen;
  logic [NUM_MACS-1:0][UPPER_W-1:0] link_upper_next;
  logic [NUM_MACS-1:0][ADDED_W-1:0] link_added;
  logic [NUM_MACS-1:0][ BUSY_W-1:0] link_busy_next;

  always_comb begin
    for (int link = 0; link < NUM_MACS; link++) begin
      logic [ADDED_W:0] low;

      link_fallen[link] = (link_busy[link] > EIGHTHS_PER_CYCLE) ?
          link_busy[link] - EIGHTHS_PER_CYCLE : '0;
      link_upper_next[link] = link_fallen[link][BUSY_W-1:ADDED_W] + UPPER_W'(1);

      link_added[link] = '0;
      for (int mac_index = 0; mac_index < NUM_MACS; mac_index++) begin
        if (start[mac_index] && link_of_mac[mac_index] == link[0]) begin
          link_added[link] = link_added[link] +
              ADDED_W'({wire_time(s_axis_tuser[winner[mac_index]]), 3'b000});
        end
      end

      low = (ADDED_W + 1)'(link_fallen[link][ADDED_W-1:0]) + (ADDED_W + 1)'(link_added[link]);
      if (!low[ADDED_W]) begin
        link_busy_next[link] = {link_fallen[link][BUSY_W-1:ADDED_W], low[ADDED_W-1:0]};
      end else if (link_upper_next[link] == '0) begin
        link_busy_next[link] = '1;
      end else begin
        link_busy_next[link] = {link_upper_next[link], low[ADDED_W-1:0]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_busy <= '0;
    end else begin
      link_busy <= link_busy_next;
    end
  end

  // STATISTICS EVENTS
  logic [NUM_CLASSES-1:0] waited;  // the offered frame was already counted as held back
  logic [NUM_CLASSES-1:0] started;

  always_comb begin
    transmit_csr_frame = '0;
    transmit_csr_length_mismatch = '0;
    started = '0;
    for (int mac_index = 0; mac_index < NUM_MACS; mac_index++) begin
      if (last_taken[mac_index]) begin
        transmit_csr_frame[mac[mac_index].class_id] = 1'b1;
        transmit_csr_length_mismatch[mac[mac_index].class_id] =
            bytes_after[mac_index] != BYTES_W'(mac[mac_index].length);
      end
      if (start[mac_index]) begin
        started[winner[mac_index]] = 1'b1;
      end
    end
  end

  assign transmit_csr_guard_wait = offered & schedule_transmit_gates_s3[NUM_CLASSES-1:0] &
      ~guard_ok & ~waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '0;
    end else begin
      waited <= (waited | transmit_csr_guard_wait) & ~started;
    end
  end

endmodule
