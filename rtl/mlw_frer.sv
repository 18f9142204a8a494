// IEEE 802.1CB frame replication and elimination engine: sequence generation and recovery.
module mlw_frer
  import mlw_frer_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_STREAMS = 32,
    parameter int unsigned USER_W = 19,
    localparam int unsigned STREAM_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1,
    localparam int unsigned TUSER_W = USER_W + 1 + STREAM_W
) (
    input logic clk,
    input logic rst_n,

    // INPUT STREAMS
    input logic [NUM_PORTS-1:0] s_axis_tvalid,
    output logic [NUM_PORTS-1:0] s_axis_tready,
    input logic [NUM_PORTS-1:0][BEAT_BITS-1:0] s_axis_tdata,
    input logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] s_axis_tkeep,
    input logic [NUM_PORTS-1:0] s_axis_tlast,
    input logic [NUM_PORTS-1:0][TUSER_W-1:0] s_axis_tuser,

    // OUTPUT STREAMS
    output logic [NUM_PORTS-1:0] m_axis_tvalid,
    input logic [NUM_PORTS-1:0] m_axis_tready,
    output logic [NUM_PORTS-1:0][BEAT_BITS-1:0] m_axis_tdata,
    output logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] m_axis_tkeep,
    output logic [NUM_PORTS-1:0] m_axis_tlast,
    output logic [NUM_PORTS-1:0][TUSER_W-1:0] m_axis_tuser,

    // APB
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr
);

  // RESET
  logic rst_sync_n;
  logic running;  // high from the first cycle after reset

  mlw_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // PORTS
  logic [NUM_PORTS-1:0] port_decision_request;
  header_t [NUM_PORTS-1:0] port_decision_header;
  logic [NUM_PORTS-1:0][STREAM_W-1:0] port_decision_stream;
  logic [NUM_PORTS-1:0] decision_port_grant;
  logic [NUM_PORTS-1:0] decision_port_verdict;
  edit_e decision_port_edit;
  logic [SEQ_W-1:0] decision_port_sequence;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    mlw_frer_port #(
        .STREAM_W      (STREAM_W),
        .TUSER_W       (TUSER_W),
        .BEAT_RAM_DEPTH(NUM_PORTS + BEAT_RAM_MARGIN)
    ) u_port (
        .clk                   (clk),
        .rst_n                 (rst_sync_n),
        .running               (running),
        .s_axis_tvalid         (s_axis_tvalid[port]),
        .s_axis_tready         (s_axis_tready[port]),
        .s_axis_tdata          (s_axis_tdata[port]),
        .s_axis_tkeep          (s_axis_tkeep[port]),
        .s_axis_tlast          (s_axis_tlast[port]),
        .s_axis_tuser          (s_axis_tuser[port]),
        .m_axis_tvalid         (m_axis_tvalid[port]),
        .m_axis_tready         (m_axis_tready[port]),
        .m_axis_tdata          (m_axis_tdata[port]),
        .m_axis_tkeep          (m_axis_tkeep[port]),
        .m_axis_tlast          (m_axis_tlast[port]),
        .m_axis_tuser          (m_axis_tuser[port]),
        .port_decision_request (port_decision_request[port]),
        .port_decision_header  (port_decision_header[port]),
        .port_decision_stream  (port_decision_stream[port]),
        .decision_port_grant   (decision_port_grant[port]),
        .decision_port_verdict (decision_port_verdict[port]),
        .decision_port_edit    (decision_port_edit),
        .decision_port_sequence(decision_port_sequence)
    );
  end

  // DECISIONS
  logic regs_control_write;
  logic regs_gen_seq_write;
  logic [STREAM_W-1:0] regs_write_stream;
  stream_control_t regs_control_value;
  logic [SEQ_W-1:0] regs_gen_seq_value;
  stream_control_t [NUM_STREAMS-1:0] stream_control;
  logic [NUM_STREAMS-1:0][SEQ_W-1:0] stream_gen_seq;
  recovery_t [NUM_STREAMS-1:0] stream_recovery;
  logic event_valid;
  logic [STREAM_W-1:0] event_stream;
  outcome_t event_outcome;
  logic [LOST_W-1:0] event_lost;
  logic [NUM_STREAMS-1:0] event_resets;
  logic regs_counter_read;
  logic decision_counter_read;
  logic [STREAM_W-1:0] decision_counter_stream;
  logic decision_late_read;
  logic [STREAM_W-1:0] decision_late_stream;

  mlw_frer_decision #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_decision (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .running                (running),
      .port_decision_request  (port_decision_request),
      .port_decision_header   (port_decision_header),
      .port_decision_stream   (port_decision_stream),
      .decision_port_grant    (decision_port_grant),
      .decision_port_verdict  (decision_port_verdict),
      .decision_port_edit     (decision_port_edit),
      .decision_port_sequence (decision_port_sequence),
      .regs_control_write     (regs_control_write),
      .regs_gen_seq_write     (regs_gen_seq_write),
      .regs_write_stream      (regs_write_stream),
      .regs_control_value     (regs_control_value),
      .regs_gen_seq_value     (regs_gen_seq_value),
      .regs_counter_read      (regs_counter_read),
      .decision_counter_read  (decision_counter_read),
      .decision_counter_stream(decision_counter_stream),
      .decision_late_read     (decision_late_read),
      .decision_late_stream   (decision_late_stream),
      .stream_control         (stream_control),
      .stream_gen_seq         (stream_gen_seq),
      .stream_recovery        (stream_recovery),
      .event_valid            (event_valid),
      .event_stream           (event_stream),
      .event_outcome          (event_outcome),
      .event_lost             (event_lost),
      .event_resets           (event_resets)
  );

  // REGISTERS
  mlw_frer_regs #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_STREAMS(NUM_STREAMS),
      .USER_W     (USER_W)
  ) u_regs (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .running                (running),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .regs_control_write     (regs_control_write),
      .regs_gen_seq_write     (regs_gen_seq_write),
      .regs_write_stream      (regs_write_stream),
      .regs_control_value     (regs_control_value),
      .regs_gen_seq_value     (regs_gen_seq_value),
      .stream_control         (stream_control),
      .stream_gen_seq         (stream_gen_seq),
      .stream_recovery        (stream_recovery),
      .decision_counter_read  (decision_counter_read),
      .decision_counter_stream(decision_counter_stream),
      .decision_late_read     (decision_late_read),
      .decision_late_stream   (decision_late_stream),
      .regs_counter_read      (regs_counter_read),
      .event_valid            (event_valid),
      .event_stream           (event_stream),
      .event_outcome          (event_outcome),
      .event_lost             (event_lost),
      .event_resets           (event_resets)
  );

endmodule
