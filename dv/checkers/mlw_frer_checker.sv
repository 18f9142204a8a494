// Assertions on the replication engine: handshakes, port buffers, decision slots and stream state.
module mlw_frer_checker
  import mlw_frer_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_STREAMS = 32,
    parameter int unsigned USER_W = 19,
    localparam int unsigned STREAM_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1,
    localparam int unsigned TUSER_W = USER_W + 1 + STREAM_W
) (
    input logic clk,
    input logic rst_sync_n,
    input logic running,

    // verilator lint_off UNUSEDSIGNAL
    input logic [NUM_PORTS-1:0] s_axis_tvalid,
    input logic [NUM_PORTS-1:0] s_axis_tready,
    input logic [NUM_PORTS-1:0] s_axis_tlast,
    input logic [NUM_PORTS-1:0] m_axis_tvalid,
    input logic [NUM_PORTS-1:0] m_axis_tready,
    input logic [NUM_PORTS-1:0][BEAT_BITS-1:0] m_axis_tdata,
    input logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] m_axis_tkeep,
    input logic [NUM_PORTS-1:0] m_axis_tlast,
    input logic [NUM_PORTS-1:0][TUSER_W-1:0] m_axis_tuser,
    input logic pready,
    input logic psel,
    input logic penable,

    input logic [NUM_PORTS-1:0] port_decision_request,
    input header_t [NUM_PORTS-1:0] port_decision_header,
    input logic [NUM_PORTS-1:0] decision_port_grant,
    input logic [NUM_PORTS-1:0] decision_port_verdict,
    input edit_e decision_port_edit,
    input stream_control_t [NUM_STREAMS-1:0] stream_control,
    input recovery_t [NUM_STREAMS-1:0] stream_recovery,
    input logic event_valid,
    input outcome_t event_outcome
    // verilator lint_on UNUSEDSIGNAL
);

  int   failures = 0;

  // RESET
  // Random initial state can hide the first falling edge of the reset, so the check starts at the
  // second clock edge.
  logic reset_check_armed = 1'b0;

  always_ff @(posedge clk) reset_check_armed <= 1'b1;

  logic checks_off;

  assign checks_off = !reset_check_armed || !rst_sync_n;

  assert property (@(posedge clk) reset_check_armed && !running |-> s_axis_tready == '0 && m_axis_tvalid == '0 && !pready)
  else begin
    failures++;
    $error("a port or PREADY is live in reset");
  end

  // DECISION SLOTS
  // One grant a cycle, only to a requesting port, and its verdict exactly one cycle later.
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(decision_port_grant))
  else begin
    failures++;
    $error("two ports granted in one cycle");
  end

  assert property (@(posedge clk) disable iff (checks_off)
                   (decision_port_grant & ~port_decision_request) == '0)
  else begin
    failures++;
    $error("grant without a request");
  end

  assert property (@(posedge clk) disable iff (checks_off) decision_port_verdict == $past(
      decision_port_grant
  ))
  else begin
    failures++;
    $error("verdict not one cycle after its grant");
  end

  // COUNTER RAM
  // A counter read takes the select stage's RAM read and its slot, and the RAM is written only by
  // the event stage.
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {u_regs.regs_counter_read, u_regs.decision_counter_read, u_regs.decision_late_read}
  ))
  else begin
    failures++;
    $error("two reads of the counter RAM in one cycle");
  end

  assert property (@(posedge clk) disable iff (checks_off)
                   u_decision.late_read_q |-> decision_port_grant == '0)
  else begin
    failures++;
    $error("a grant in the cycle of a late counter read");
  end

  // No port loses two decision slots in a row
  assert property (@(posedge clk) disable iff (checks_off)
                   u_decision.select_request && u_decision.slot_lost_q[u_decision.select_port_q] |->
                   u_decision.select_valid)
  else begin
    failures++;
    $error("a port lost a second decision slot in a row");
  end

  assert property (@(posedge clk) disable iff (checks_off)
                   u_regs.counter_write == event_valid)
  else begin
    failures++;
    $error("counter RAM write without an event, or an event without its write");
  end

  assert property (@(posedge clk) disable iff (checks_off)
                   u_regs.counter_write |-> !$isunknown(u_regs.counter_write_word))
  else begin
    failures++;
    $error("counter RAM written with an undefined word");
  end

  // An event carries exactly one recovery outcome or none
  assert property (@(posedge clk) disable iff (checks_off) event_valid |-> $onehot0(
      {
        event_outcome.passed,
        event_outcome.discarded,
        event_outcome.rogue,
        event_outcome.tagless,
        event_outcome.generated
      }
  ))
  else begin
    failures++;
    $error("one decision with two outcomes");
  end

  assert property (@(posedge clk) disable iff (checks_off)
                   event_valid && event_outcome.out_of_order |-> event_outcome.passed)
  else begin
    failures++;
    $error("out of order counted on a frame that did not pass");
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_check
    // OUTPUT HANDSHAKE
    assert property (@(posedge clk) disable iff (checks_off)
                     m_axis_tvalid[port] && !m_axis_tready[port] |=>
                     m_axis_tvalid[port] && $stable(
        m_axis_tdata[port]
    ) && $stable(
        m_axis_tkeep[port]
    ) && $stable(
        m_axis_tlast[port]
    ) && $stable(
        m_axis_tuser[port]
    ))
    else begin
      failures++;
      $error("port %0d output beat changed while stalled", port);
    end

    assert property (@(posedge clk) disable iff (checks_off)
                     m_axis_tvalid[port] |-> (m_axis_tlast[port] ? m_axis_tkeep[port] != '0 &&
                     ((m_axis_tkeep[port] + 1'b1) & m_axis_tkeep[port]) == '0 :
                     m_axis_tkeep[port] == '1))
    else begin
      failures++;
      $error("port %0d output tkeep %h breaks the beat rule", port, m_axis_tkeep[port]);
    end

    // Every tuser of a frame equals its first
    logic inside_q;
    logic [TUSER_W-1:0] user_q;

    always_ff @(posedge clk or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        inside_q <= 1'b0;
      end else if (m_axis_tvalid[port] && m_axis_tready[port]) begin
        inside_q <= !m_axis_tlast[port];
        user_q   <= m_axis_tuser[port];
      end
    end

    assert property (@(posedge clk) disable iff (checks_off)
                     inside_q && m_axis_tvalid[port] |-> m_axis_tuser[port] == user_q)
    else begin
      failures++;
      $error("port %0d tuser changed inside a frame", port);
    end

    // BUFFERING
    // The beat buffer and the frame list are reached in the port by name from the engine's scope.
    assert property (@(posedge clk) disable iff (checks_off)
                     s_axis_tready[port] |-> !g_port[port].u_port.buffer_full)
    else begin
      failures++;
      $error("port %0d takes a beat into a full buffer", port);
    end

    assert property (@(posedge clk) disable iff (checks_off)
                     g_port[port].u_port.buffer_pop |-> !g_port[port].u_port.buffer_empty)
    else begin
      failures++;
      $error("port %0d pops an empty buffer", port);
    end

    assert property (@(posedge clk) disable iff (checks_off)
                     g_port[port].u_port.ram_count_q <= NUM_PORTS + BEAT_RAM_MARGIN)
    else begin
      failures++;
      $error("port %0d holds more beats than its RAM", port);
    end

    assert property (@(posedge clk) disable iff (checks_off)
                     g_port[port].u_port.beat_read |=> g_port[port].u_port.head_valid_q)
    else begin
      failures++;
      $error("port %0d read a beat that did not reach the head", port);
    end

    assert property (@(posedge clk) disable iff (checks_off)
                     g_port[port].u_port.list_count_q <= FRAME_SLOTS)
    else begin
      failures++;
      $error("port %0d lists more frames than it has entries", port);
    end

    assert property (@(posedge clk) disable iff (checks_off)
                     g_port[port].u_port.buffer_pop |-> g_port[port].u_port.read_ready)
    else begin
      failures++;
      $error("port %0d moves a beat of an undecided frame", port);
    end

    // Insert needs room for an R-TAG and strip needs one
    assert property (@(posedge clk) disable iff (checks_off)
                     decision_port_verdict[port] && decision_port_edit == EDIT_INSERT |->
                     $past(
        port_decision_header[port].long_enough
    ))
    else begin
      failures++;
      $error("port %0d inserts into a frame under 12 bytes", port);
    end

    assert property (@(posedge clk) disable iff (checks_off)
                     decision_port_verdict[port] && decision_port_edit == EDIT_STRIP |->
                     $past(
        port_decision_header[port].has_rtag
    ))
    else begin
      failures++;
      $error("port %0d strips a frame without an R-TAG", port);
    end
  end

  // STREAM STATE
  // History bits at and above the length stay clear, and TakeAny leaves an empty history.
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    assert property (@(posedge clk) disable iff (checks_off)
                     (stream_recovery[stream].history >> stream_control[stream].history_length) == '0)
    else begin
      failures++;
      $error("stream %0d history beyond its length", stream);
    end

    assert property (@(posedge clk) disable iff (checks_off)
                     stream_recovery[stream].take_any |-> stream_recovery[stream].history == '0)
    else begin
      failures++;
      $error("stream %0d keeps history under TakeAny", stream);
    end

    assert property (@(posedge clk) disable iff (checks_off)
                     stream_control[stream].history_length inside {[HISTORY_MIN : HISTORY_MAX]})
    else begin
      failures++;
      $error("stream %0d history length out of range", stream);
    end
  end

endmodule

bind mlw_frer mlw_frer_checker #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_STREAMS(NUM_STREAMS),
    .USER_W     (USER_W)
) u_frer_checker (.*);
