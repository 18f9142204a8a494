// Output packer of a replication engine port: inserts or strips the R-TAG and drops frames.
module mlw_frer_packer
  import mlw_frer_pkg::*;
#(
    parameter int unsigned TUSER_W = 25
) (
    input logic clk,
    input logic rst_n,

    // DECIDED FRAME
    input logic frame_ready,
    input edit_e frame_edit,
    input logic [SEQ_W-1:0] frame_sequence,
    input logic [TUSER_W-1:0] frame_user,
    input logic frame_vlan,
    input logic frame_short_tail,
    output logic frame_done,

    // BUFFERED BEATS
    input logic beat_valid,
    input logic [BEAT_BITS-1:0] beat_data,
    input logic [BEAT_BYTES-1:0] beat_keep,
    input logic beat_last,
    output logic beat_pop,

    // OUTPUT STREAM
    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic [BEAT_BITS-1:0] m_axis_tdata,
    output logic [BEAT_BYTES-1:0] m_axis_tkeep,
    output logic m_axis_tlast,
    output logic [TUSER_W-1:0] m_axis_tuser
);

  localparam int unsigned CARRY_BYTES = 6;
  localparam int unsigned CARRY_BITS = CARRY_BYTES * 8;

  // Bytes of the inserted R-TAG that fall in beat 1: 0xF1, 0xC1 and the reserved pair
  localparam logic [31:0] RTAG_FIRST_WORD = {16'h0000, RTAG_TYPE_LOW, RTAG_TYPE_HIGH};
  localparam logic [KEEP_COUNT_W-1:0] RTAG_BYTES = KEEP_COUNT_W'(6);

  logic [1:0] beat_index_q;  // input beat of the frame, stops at 3
  logic [CARRY_BITS-1:0] carry_q;  // bytes held back for the next output beat
  logic extra_q;  // one more output beat, made of carried bytes only
  logic [KEEP_COUNT_W-1:0] extra_bytes_q;

  logic advance;
  logic [KEEP_COUNT_W-1:0] last_bytes;

  assign advance = !m_axis_tvalid || m_axis_tready;
  assign last_bytes = keep_bytes(beat_keep);

  // BEAT EDIT
  // The R-TAG starts at byte 12, or at byte 16 behind a VLAN tag, and every frame that reaches
  // insert or strip is long enough for it, so the beats before the R-TAG are never short.
  logic emit;
  logic [BEAT_BITS-1:0] emit_data;
  logic [BEAT_BYTES-1:0] emit_keep;
  logic emit_last;
  logic pop_needs_output;
  logic [CARRY_BITS-1:0] carry_next;
  logic extra_next;
  logic [KEEP_COUNT_W-1:0] extra_bytes_next;

  always_comb begin
    emit = 1'b0;
    emit_data = beat_data;
    emit_keep = beat_keep;
    emit_last = beat_last;
    pop_needs_output = 1'b1;
    carry_next = carry_q;
    extra_next = 1'b0;
    extra_bytes_next = extra_bytes_q;

    case (frame_edit)
      EDIT_NONE: emit = 1'b1;

      EDIT_DROP: pop_needs_output = 1'b0;

      EDIT_INSERT: begin
        emit = 1'b1;
        if (beat_index_q == 2'd1 && frame_vlan) begin
          emit_last = 1'b0;
          carry_next = {
            frame_sequence[7:0], frame_sequence[15:8], 16'h0000, RTAG_TYPE_LOW, RTAG_TYPE_HIGH
          };
          extra_next = beat_last;
          extra_bytes_next = RTAG_BYTES;
        end else if (beat_index_q == 2'd1) begin
          emit_data = {RTAG_FIRST_WORD, beat_data[31:0]};
          emit_keep = '1;
          emit_last = 1'b0;
          carry_next = {beat_data[63:32], frame_sequence[7:0], frame_sequence[15:8]};
          extra_next = beat_last;
          extra_bytes_next = last_bytes - KEEP_COUNT_W'(2);
        end else if (beat_index_q != 2'd0) begin
          emit_data  = {beat_data[15:0], carry_q};
          carry_next = beat_data[63:16];
          if (beat_last && last_bytes > KEEP_COUNT_W'(2)) begin
            emit_keep = '1;
            emit_last = 1'b0;
            extra_next = 1'b1;
            extra_bytes_next = last_bytes - KEEP_COUNT_W'(2);
          end else if (beat_last) begin
            emit_keep = keep_mask(last_bytes + RTAG_BYTES);
          end
        end
      end

      // The beat that holds the start of the R-TAG sends nothing. Behind a VLAN tag that is
      // beat 2, and a frame whose bytes end with the R-TAG has its tlast on beat 1.
      EDIT_STRIP: begin
        emit = 1'b1;
        if (frame_vlan && beat_index_q == 2'd1) begin
          emit_last = frame_short_tail;
        end else if (frame_vlan ? beat_index_q == 2'd2 : beat_index_q == 2'd1) begin
          emit = 1'b0;
          pop_needs_output = 1'b0;
          carry_next[31:0] = beat_data[31:0];
          if (frame_vlan) begin
            carry_next[15:0] = beat_data[63:48];
            extra_next = beat_last && last_bytes > RTAG_BYTES;
            extra_bytes_next = last_bytes - RTAG_BYTES;
          end
        end else if (beat_index_q != 2'd0) begin
          if (beat_index_q == 2'd2) begin
            emit_data = {beat_data[47:16], carry_q[31:0]};
          end else begin
            emit_data = {beat_data[47:0], carry_q[15:0]};
          end
          carry_next[15:0] = beat_data[63:48];
          if (beat_last && last_bytes > RTAG_BYTES) begin
            emit_keep = '1;
            emit_last = 1'b0;
            extra_next = 1'b1;
            extra_bytes_next = last_bytes - RTAG_BYTES;
          end else if (beat_last) begin
            emit_keep = keep_mask(last_bytes + KEEP_COUNT_W'(2));
          end
        end
      end

    endcase
  end

  // HANDSHAKE
  logic extra_send;
  logic beat_move;
  logic emit_send;

  assign extra_send = extra_q && advance;
  assign beat_move  = !extra_q && frame_ready && beat_valid && (advance || !pop_needs_output);
  assign emit_send  = beat_move && emit && advance;
  assign beat_pop   = beat_move;
  assign frame_done = extra_send || (beat_move && beat_last && !extra_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      extra_q <= 1'b0;
    end else begin
      if (beat_move) begin
        if (beat_last) begin
          beat_index_q <= '0;
        end else if (beat_index_q != 2'd3) begin
          beat_index_q <= beat_index_q + 2'd1;
        end
      end
      if (extra_send) begin
        extra_q <= 1'b0;
      end else if (beat_move) begin
        extra_q <= extra_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_move) begin
      carry_q <= carry_next;
      extra_bytes_q <= extra_bytes_next;
    end
  end

  // OUTPUT REGISTER
  // tlast is reset, unlike the data, so it is known before the first beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tlast  <= 1'b0;
    end else begin
      if (advance) begin
        m_axis_tvalid <= extra_send || (beat_move && emit);
      end
      if (extra_send) begin
        m_axis_tlast <= 1'b1;
      end else if (emit_send) begin
        m_axis_tlast <= emit_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (extra_send) begin
      m_axis_tdata <= BEAT_BITS'(carry_q);
      m_axis_tkeep <= keep_mask(extra_bytes_q);
      m_axis_tuser <= frame_user;
    end else if (emit_send) begin
      m_axis_tdata <= emit_data;
      m_axis_tkeep <= emit_keep;
      m_axis_tuser <= frame_user;
    end
  end

endmodule
