// Bound checker of the egress streams: no tvalid gap inside a frame for an eight-beat sink.
module mlw_egress_stream_checker
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0] m_axis_tvalid,
    input logic [NUM_PORTS-1:0] m_axis_tready,
    input logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] m_axis_tkeep,
    input logic [NUM_PORTS-1:0] m_axis_tlast,
    input logic buffer_egress_avoid_valid
);

  // Line rate is 125/512 beats per cycle at 64 MHz, so work is kept in 1/512 of a beat time
  localparam longint LINE_STEP = 125;
  localparam longint BEAT_UNITS = 512;
  localparam longint FULL_BEAT_BYTES = longint'(BEAT_BYTES);
  localparam longint BYTE_UNITS = BEAT_UNITS / FULL_BEAT_BYTES;
  localparam longint GAP_BYTES = 20;  // preamble and inter-frame gap
  localparam longint SINK_BEATS = 8;
  localparam longint LAG_BEATS = SINK_BEATS + 1;  // a MAC may spend a whole beat time on a partial last beat
  localparam longint LEAD_BEATS = 1;  // a MAC that starts a beat the cycle it takes it from idle

  // At 16 ports the specification lets tvalid drop for up to 13 cycles inside a frame when the
  // buffer's writer has been forcing a bank, which a late refill feels within about 40 cycles.
  localparam bit FORCED_GAP_ALLOWED = (NUM_PORTS >= 16);
  localparam int unsigned FORCED_LOOKBACK = 40;
  localparam int unsigned FORCED_GAP_CYCLES = 13;

  int unsigned failures = 0;  // read by testbenches that run past the first error
  longint checked_frames;  // frames followed to tlast with the sink inside the model
  longint excused_cycles;  // gap cycles allowed after a forced bank
  int unsigned since_forced;
  int unsigned gap_run[NUM_PORTS];

  // SINK MODEL
  // The sink that the specification promises tvalid to is a MAC that drains at 1 Gb/s from a FIFO
  // of eight beats. Its work is every byte it has taken plus the gap after each tlast, draining
  // at line rate. From the first beat of a frame it may hold eight beats of that frame, and one
  // more for every beat time after the work queued ahead of the frame has drained. A sink that
  // takes more than one beat beyond that, or falls more than about eight beats behind it (its MAC
  // would already have run dry), is some other sink, and the frame is not checked further. The
  // gap is asserted only while the sink may take another beat within the allowance itself.
  longint work[NUM_PORTS];
  longint older_work[NUM_PORTS];
  longint allowance[NUM_PORTS];  // beats the sink may have taken, in 1/512 beat
  longint taken[NUM_PORTS];  // beats of the frame taken
  bit in_frame[NUM_PORTS];
  bit eight_beat[NUM_PORTS];  // the sink has kept to the model in this frame
  bit gap_error[NUM_PORTS];

  initial begin
    checked_frames = 0;
    excused_cycles = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_forced = FORCED_LOOKBACK;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        gap_run[p] = 0;
        work[p] = 0;
        older_work[p] = 0;
        allowance[p] = 0;
        taken[p] = 0;
        in_frame[p] = 1'b0;
        eight_beat[p] = 1'b0;
        gap_error[p] = 1'b0;
      end
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        bit accepted;
        accepted = m_axis_tvalid[p] && m_axis_tready[p];

        // GAP INSIDE A FRAME
        gap_error[p] = in_frame[p] && eight_beat[p] && m_axis_tready[p] && !m_axis_tvalid[p]
            && (taken[p] + 1) * BEAT_UNITS <= allowance[p];
        gap_run[p] = gap_error[p] ? gap_run[p] + 1 : 0;
        if (gap_error[p] && FORCED_GAP_ALLOWED && since_forced < FORCED_LOOKBACK
            && gap_run[p] <= FORCED_GAP_CYCLES) begin
          gap_error[p] = 1'b0;
          excused_cycles++;
        end

        // FIRST BEAT
        if (m_axis_tvalid[p] && !in_frame[p]) begin
          in_frame[p] = 1'b1;
          eight_beat[p] = 1'b1;
          older_work[p] = work[p];
          allowance[p] = SINK_BEATS * BEAT_UNITS;
          taken[p] = 0;
        end

        // BEATS TAKEN
        if (accepted) begin
          taken[p]++;
          if (taken[p] * BEAT_UNITS > allowance[p] + LEAD_BEATS * BEAT_UNITS) begin
            eight_beat[p] = 1'b0;
          end
          work[p] += (m_axis_tlast[p] ? longint'($countones(m_axis_tkeep[p])) + GAP_BYTES
                                      : FULL_BEAT_BYTES) * BYTE_UNITS;
          if (m_axis_tlast[p]) begin
            in_frame[p] = 1'b0;
            checked_frames += eight_beat[p] ? 1 : 0;
          end
        end

        // LINE-RATE DRAIN
        work[p] = (work[p] > LINE_STEP) ? work[p] - LINE_STEP : 0;
        if (in_frame[p]) begin
          if (older_work[p] > 0) begin
            older_work[p] = (older_work[p] > LINE_STEP) ? older_work[p] - LINE_STEP : 0;
          end else begin
            allowance[p] += LINE_STEP;
          end
          if (allowance[p] - taken[p] * BEAT_UNITS > LAG_BEATS * BEAT_UNITS) begin
            eight_beat[p] = 1'b0;
          end
        end
      end
      since_forced = buffer_egress_avoid_valid ? 0
          : (since_forced < FORCED_LOOKBACK) ? since_forced + 1 : since_forced;
    end
  end

  final begin
    $display(
        "mlw_egress_stream_checker %m: %0d frames checked to tlast behind an eight-beat sink, %0d gap cycles allowed after a forced bank",
        checked_frames, excused_cycles);
  end

  // TVALID HELD TO TLAST
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n) !gap_error[p])
    else begin
      failures++;
      $error("port %0d: tvalid low inside a frame while tready is high, with the sink %0d beats into a frame it may take %0d of",
             p, taken[p], allowance[p] / BEAT_UNITS);
    end
  end

endmodule

bind mlw_egress mlw_egress_stream_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_egress_stream_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .buffer_egress_avoid_valid(buffer_egress_avoid_valid)
);
