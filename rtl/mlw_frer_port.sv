// One port of the replication engine: beat RAM, R-TAG parser and frame list.
module mlw_frer_port
  import mlw_frer_pkg::*;
#(
    parameter int unsigned STREAM_W = 5,
    parameter int unsigned TUSER_W = 25,
    parameter int unsigned BEAT_RAM_DEPTH = 24
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // INPUT STREAM
    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [BEAT_BITS-1:0] s_axis_tdata,
    input logic [BEAT_BYTES-1:0] s_axis_tkeep,
    input logic s_axis_tlast,
    input logic [TUSER_W-1:0] s_axis_tuser,

    // OUTPUT STREAM
    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic [BEAT_BITS-1:0] m_axis_tdata,
    output logic [BEAT_BYTES-1:0] m_axis_tkeep,
    output logic m_axis_tlast,
    output logic [TUSER_W-1:0] m_axis_tuser,

    // DECISIONS
    output logic port_decision_request,
    output header_t port_decision_header,
    output logic [STREAM_W-1:0] port_decision_stream,
    input logic decision_port_grant,
    input logic decision_port_verdict,
    input edit_e decision_port_edit,
    input logic [SEQ_W-1:0] decision_port_sequence
);

  localparam int unsigned BEAT_ADDR_W = $clog2(BEAT_RAM_DEPTH);
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_RAM_DEPTH + 1);
  localparam logic [BEAT_ADDR_W-1:0] LAST_ADDRESS = BEAT_ADDR_W'(BEAT_RAM_DEPTH - 1);
  localparam int unsigned LIST_COUNT_W = $clog2(FRAME_SLOTS + 1);

  typedef logic [FRAME_INDEX_W-1:0] frame_index_t;

  typedef struct packed {
    logic [BEAT_BITS-1:0] data;
    logic [BEAT_BYTES-1:0] keep;
    logic last;
  } beat_t;

  typedef struct packed {
    logic [TUSER_W-1:0] user;
    logic [STREAM_W-1:0] stream;
    header_t header;
    logic vlan;  // a VLAN tag in bytes 12 to 15 puts the R-TAG at byte 16
    logic short_tail;  // ends in beat 2 with 6 bytes, so a VLAN strip ends in beat 1
    edit_e edit;
    logic [SEQ_W-1:0] sequence_number;
  } frame_t;

  frame_t [FRAME_SLOTS-1:0] frame_q;

  // INPUT PARSER
  // The beat index stops at 3, because every R-TAG byte is in beats 1 and 2.
  logic [1:0] input_beat_q;
  logic type_match_q;  // bytes 12 and 13 of the frame arriving hold the R-TAG EtherType
  logic vlan_q;  // bytes 12 and 13 hold a VLAN TPID
  logic beat_vlan;
  logic beat_type_match;
  frame_index_t parse_index_q;
  logic beat_take;
  logic frame_start;
  logic header_done;
  logic list_full;
  logic buffer_full;
  logic parsed_stream_valid;
  logic parsed_long_enough;
  logic parsed_has_rtag;
  logic parsed_vlan;
  logic [SEQ_W-1:0] parsed_seq;

  assign frame_start = input_beat_q == 2'd0;
  assign s_axis_tready = running && !buffer_full && !(frame_start && list_full);
  assign beat_take = s_axis_tvalid && s_axis_tready;
  assign header_done = beat_take && (input_beat_q == 2'd2 || (input_beat_q < 2'd2 && s_axis_tlast));

  // Bytes 12 and 13 are bytes 4 and 5 of beat 1
  assign beat_vlan = s_axis_tkeep[5] && ((s_axis_tdata[39:32] == VLAN_TPID_HIGH &&
      s_axis_tdata[47:40] == VLAN_TPID_LOW) || (s_axis_tdata[39:32] == SERVICE_TPID_HIGH &&
      s_axis_tdata[47:40] == SERVICE_TPID_LOW));
  assign beat_type_match = s_axis_tdata[39:32] == RTAG_TYPE_HIGH &&
      s_axis_tdata[47:40] == RTAG_TYPE_LOW;

  // A frame ending in beat 1 has room for an R-TAG when byte 11 (byte 15 behind a VLAN tag) is
  // there. One reaching beat 2 carries an R-TAG when its sequence number is complete.
  assign parsed_vlan = (input_beat_q == 2'd1) ? beat_vlan : vlan_q;
  assign parsed_stream_valid = frame_start ? s_axis_tuser[STREAM_W] :
      frame_q[parse_index_q].user[STREAM_W];
  assign parsed_long_enough = input_beat_q == 2'd2 ||
      (input_beat_q == 2'd1 && (beat_vlan ? s_axis_tkeep[7] : s_axis_tkeep[3]));
  assign parsed_has_rtag = input_beat_q == 2'd2 && (vlan_q ? s_axis_tkeep[5] &&
      s_axis_tdata[7:0] == RTAG_TYPE_HIGH && s_axis_tdata[15:8] == RTAG_TYPE_LOW :
      type_match_q && s_axis_tkeep[1]);
  assign parsed_seq = vlan_q ? {s_axis_tdata[39:32], s_axis_tdata[47:40]} :
      {s_axis_tdata[7:0], s_axis_tdata[15:8]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_beat_q  <= '0;
      type_match_q  <= 1'b0;
      vlan_q        <= 1'b0;
      parse_index_q <= '0;
    end else if (beat_take) begin
      if (s_axis_tlast) begin
        input_beat_q <= '0;
      end else if (input_beat_q != 2'd3) begin
        input_beat_q <= input_beat_q + 2'd1;
      end
      if (input_beat_q == 2'd0) begin
        vlan_q <= 1'b0;
      end else if (input_beat_q == 2'd1) begin
        type_match_q <= beat_type_match;
        vlan_q <= beat_vlan;
      end
      if (s_axis_tlast) begin
        parse_index_q <= parse_index_q + 1'b1;
      end
    end
  end

  // BEAT BUFFER
  // The RAM's read register is the head beat. A read is issued when the head is empty or popped,
  // so the packer can take a beat every cycle.
  beat_t buffer_head;
  beat_t buffer_tail;
  logic buffer_empty;
  logic buffer_pop;
  logic beat_read;
  logic head_valid_q;
  logic [BEAT_ADDR_W-1:0] write_address_q;
  logic [BEAT_ADDR_W-1:0] read_address_q;
  logic [BEAT_COUNT_W-1:0] ram_count_q;  // written and not yet read

  assign buffer_tail = '{data: s_axis_tdata, keep: s_axis_tkeep, last: s_axis_tlast};
  assign buffer_full = ram_count_q == BEAT_COUNT_W'(BEAT_RAM_DEPTH);
  assign buffer_empty = !head_valid_q;
  assign beat_read = ram_count_q != '0 && (!head_valid_q || buffer_pop);

  mlw_sram_2p #(
      .DEPTH(BEAT_RAM_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_beat_ram (
      .clk          (clk),
      .read_enable  (beat_read),
      .read_address (read_address_q),
      .read_data    (buffer_head),
      .write_enable (beat_take),
      .write_address(write_address_q),
      .write_data   (buffer_tail)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      write_address_q <= '0;
      read_address_q <= '0;
      ram_count_q <= '0;
    end else begin
      if (beat_read) begin
        head_valid_q <= 1'b1;
      end else if (buffer_pop) begin
        head_valid_q <= 1'b0;
      end
      if (beat_take) begin
        write_address_q <= (write_address_q == LAST_ADDRESS) ? '0 : write_address_q + 1'b1;
      end
      if (beat_read) begin
        read_address_q <= (read_address_q == LAST_ADDRESS) ? '0 : read_address_q + 1'b1;
      end
      ram_count_q <= ram_count_q + BEAT_COUNT_W'(beat_take) - BEAT_COUNT_W'(beat_read);
    end
  end

  // FRAME LIST
  // A frame takes its entry at its first beat and frees it when its last beat has left. Entries
  // are decided in order, so the request, grant and verdict pointers simply walk the list.
  logic [FRAME_SLOTS-1:0] header_ready_q;
  logic [FRAME_SLOTS-1:0] decided_q;
  frame_index_t request_index_q;
  frame_index_t verdict_index_q;
  frame_index_t read_index_q;
  logic [LIST_COUNT_W-1:0] list_count_q;
  logic frame_done;

  assign list_full = list_count_q == LIST_COUNT_W'(FRAME_SLOTS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_ready_q <= '0;
      decided_q <= '0;
      request_index_q <= '0;
      verdict_index_q <= '0;
      read_index_q <= '0;
      list_count_q <= '0;
    end else begin
      if (beat_take && frame_start) begin
        decided_q[parse_index_q] <= 1'b0;
      end
      if (header_done) begin
        header_ready_q[parse_index_q] <= 1'b1;
      end
      if (decision_port_grant) begin
        header_ready_q[request_index_q] <= 1'b0;
        request_index_q <= request_index_q + 1'b1;
      end
      if (decision_port_verdict) begin
        decided_q[verdict_index_q] <= 1'b1;
        verdict_index_q <= verdict_index_q + 1'b1;
      end
      if (frame_done) begin
        read_index_q <= read_index_q + 1'b1;
      end
      list_count_q <= list_count_q + LIST_COUNT_W'(beat_take && frame_start) -
          LIST_COUNT_W'(frame_done);
    end
  end

  // Frame records are data and are written before their flags are set
  always_ff @(posedge clk) begin
    if (beat_take && frame_start) begin
      frame_q[parse_index_q].user   <= s_axis_tuser;
      frame_q[parse_index_q].stream <= s_axis_tuser[STREAM_W-1:0];
    end
    if (header_done) begin
      frame_q[parse_index_q].header <= '{
          stream_valid: parsed_stream_valid,
          long_enough: parsed_long_enough,
          has_rtag: parsed_has_rtag,
          seq: parsed_seq
      };
      frame_q[parse_index_q].vlan <= parsed_vlan;
      frame_q[parse_index_q].short_tail <= input_beat_q == 2'd2 && s_axis_tlast &&
          s_axis_tkeep == 8'h3F;
    end
    if (decision_port_verdict) begin
      frame_q[verdict_index_q].edit <= decision_port_edit;
      frame_q[verdict_index_q].sequence_number <= decision_port_sequence;
    end
  end

  assign port_decision_request = header_ready_q[request_index_q];
  assign port_decision_header  = frame_q[request_index_q].header;
  assign port_decision_stream  = frame_q[request_index_q].stream;

  // OUTPUT PACKER
  logic read_ready;

  assign read_ready = list_count_q != '0 && decided_q[read_index_q];

  mlw_frer_packer #(
      .TUSER_W(TUSER_W)
  ) u_packer (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_ready     (read_ready),
      .frame_edit      (frame_q[read_index_q].edit),
      .frame_sequence  (frame_q[read_index_q].sequence_number),
      .frame_user      (frame_q[read_index_q].user),
      .frame_vlan      (frame_q[read_index_q].vlan),
      .frame_short_tail(frame_q[read_index_q].short_tail),
      .frame_done      (frame_done),
      .beat_valid      (!buffer_empty),
      .beat_data       (buffer_head.data),
      .beat_keep       (buffer_head.keep),
      .beat_last       (buffer_head.last),
      .beat_pop        (buffer_pop),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tkeep    (m_axis_tkeep),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tuser    (m_axis_tuser)
  );

endmodule
