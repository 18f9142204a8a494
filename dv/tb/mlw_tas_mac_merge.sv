module mlw_tas_mac_merge
  import mlw_tb_pkg::*;
#(
  parameter int FIFO_BEATS = 8
) (
  input logic clk,
  input logic rst_n,
  input longint cycle,
  input logic preemption_enable,
  input logic preempt_hold,
  input logic express_tvalid,
  output logic express_tready,
  input logic [7:0] express_tkeep,
  input logic express_tlast,
  input logic preemptable_tvalid,
  output logic preemptable_tready,
  input logic [7:0] preemptable_tkeep,
  input logic preemptable_tlast
);

  localparam int EXPRESS = 0;
  localparam int PREEMPTABLE = 1;

  // MAC MERGE SUBLAYER
  localparam int PREAMBLE_BYTES = 8;  // preamble and SFD, or SMD-C and frame count on a resume
  localparam int CHECK_BYTES = 4;  // FCS, or mCRC at the end of a cut fragment
  localparam int GAP_BYTES = 12;
  localparam int PAD_BYTES = 60;
  localparam int MIN_FRAGMENT_DATA = 60;  // data before a cut, a 64-byte fragment with the mCRC
  localparam int MIN_REST_DATA = 60;  // data after a cut, a 64-byte fragment with the FCS

  typedef enum int {
    WIRE_IDLE,
    WIRE_PREAMBLE,
    WIRE_DATA,
    WIRE_TRAILER
  } wire_state_e;

  // One MAC: its transmit FIFO and where its frame is on the wire
  int fifo_bytes[2][$];
  bit fifo_last[2][$];
  int frame_lengths[2][$];  // lengths of the frames started on the MAC, not yet on the wire
  wire_state_e wire_state[2];
  int wire_count[2];
  int frame_bytes[2];  // data bytes of the frame sent so far
  int frame_length[2];  // -1 until the first data byte
  int fragment_bytes;  // data bytes of the preemptable fragment on the wire
  bit cut_pending;  // the preemptable frame was cut and waits to resume
  bit hold_seen;
  int credit;
  int owner;  // MAC whose bytes are on the wire, or -1
  int express_wait;  // byte times an express frame has waited behind a preemptable fragment
  longint ready_from[2];  // tready stays low in the cycles before this one

  // FIGURES AND COVER COUNTS
  longint underruns[2];
  longint preemptions;  // fragments cut for an express frame
  longint hold_cuts;  // fragments cut for a hold
  longint hold_deferred;  // a hold came before the fragment held 60 data bytes
  longint hold_in_tail;  // a hold came with fewer than 60 data bytes of the frame left
  longint hold_stalls;
  longint longest_express_wait;
  longint busy_bytes[2];

  function automatic void clear();
    for (int m = 0; m < 2; m++) begin
      fifo_bytes[m].delete();
      fifo_last[m].delete();
      frame_lengths[m].delete();
      wire_state[m] = WIRE_IDLE;
      wire_count[m] = 0;
      frame_bytes[m] = 0;
      frame_length[m] = -1;
    end
    fragment_bytes = 0;
    cut_pending = 1'b0;
    hold_seen = 1'b0;
    credit = 0;
    owner = -1;
    express_wait = 0;
  endfunction

  // The testbench names the length of every frame that it sees start on a MAC
  function automatic void expect_frame(int m, int length);
    frame_lengths[m].push_back(length);
  endfunction

  // Hold tready of MAC m low up to the cycle before n, so that a waiting beat is taken in cycle n
  function automatic void stall_until(int m, longint n);
    ready_from[m] = n;
  endfunction

  function automatic bit has_frame(int m);
    return fifo_bytes[m].size() != 0;
  endfunction

  function automatic bit mid_frame(int m);
    return wire_state[m] != WIRE_IDLE || (m == PREEMPTABLE && cut_pending);
  endfunction

  function automatic string mac_name(int m);
    return (m == EXPRESS) ? "express" : "preemptable";
  endfunction

  function automatic int data_left(int m);
    return frame_length[m] - frame_bytes[m];
  endfunction

  // A preemptable fragment may end only with 60 data bytes in it and 60 of the frame still to go
  function automatic bit may_cut();
    return fragment_bytes >= MIN_FRAGMENT_DATA && frame_length[PREEMPTABLE] >= 0 &&
        data_left(PREEMPTABLE) >= MIN_REST_DATA;
  endfunction

  function automatic void send_data(int m);
    if (fifo_bytes[m].size() == 0) begin
      underruns[m]++;
      fail($sformatf("%s MAC: transmit FIFO ran empty inside a frame at cycle %0d", mac_name(m),
                     cycle));
      return;
    end
    if (frame_length[m] < 0) begin
      if (frame_lengths[m].size() == 0) begin
        fail($sformatf("%s MAC: frame on the wire at cycle %0d that the testbench never started",
                       mac_name(m), cycle));
      end
      frame_length[m] = frame_lengths[m].pop_front();
    end
    frame_bytes[m]++;
    if (m == PREEMPTABLE) fragment_bytes++;
    fifo_bytes[m][0]--;
    if (fifo_bytes[m][0] != 0) return;

    void'(fifo_bytes[m].pop_front());
    if (fifo_last[m].pop_front()) begin
      if (frame_bytes[m] != frame_length[m]) begin
        fail($sformatf("%s MAC: frame of %0d bytes ended after %0d at cycle %0d", mac_name(m),
                       frame_length[m], frame_bytes[m], cycle));
      end

      // Padding, FCS and gap
      wire_state[m] = WIRE_TRAILER;
      wire_count[m] = ((frame_bytes[m] < PAD_BYTES) ? PAD_BYTES - frame_bytes[m] : 0) +
          CHECK_BYTES + GAP_BYTES;
      frame_bytes[m] = 0;
      frame_length[m] = -1;
    end
  endfunction

  // One byte time on the wire of MAC m
  function automatic void send_byte(int m);
    busy_bytes[m]++;
    case (wire_state[m])
      WIRE_IDLE: begin
        wire_state[m] = WIRE_PREAMBLE;
        wire_count[m] = PREAMBLE_BYTES - 1;
        if (m == PREEMPTABLE) begin
          fragment_bytes = 0;
          cut_pending = 1'b0;
        end
      end
      WIRE_PREAMBLE: begin
        wire_count[m]--;
        if (wire_count[m] == 0) wire_state[m] = WIRE_DATA;
      end
      WIRE_DATA: send_data(m);
      default: begin
        wire_count[m]--;
        if (wire_count[m] == 0) wire_state[m] = WIRE_IDLE;
      end
    endcase
  endfunction

  // End the preemptable fragment with its mCRC and the gap
  function automatic void cut_fragment(bit for_hold);
    wire_state[PREEMPTABLE] = WIRE_TRAILER;
    wire_count[PREEMPTABLE] = CHECK_BYTES + GAP_BYTES;
    cut_pending = 1'b1;
    if (for_hold) hold_cuts++;
    else preemptions++;
  endfunction

  // Note when a hold first meets a preemptable fragment, and where in it
  function automatic void watch_hold(bit hold);
    if (!hold) begin
      hold_seen = 1'b0;
      return;
    end
    if (hold_seen || wire_state[PREEMPTABLE] != WIRE_DATA) return;
    hold_seen = 1'b1;
    if (fragment_bytes < MIN_FRAGMENT_DATA) hold_deferred++;
    if (frame_length[PREEMPTABLE] >= 0 && data_left(PREEMPTABLE) < MIN_REST_DATA) hold_in_tail++;
  endfunction

  // The express MAC goes first. With preemption, a preemptable fragment on the wire is cut for an
  // express frame or a hold as soon as the fragment rules allow, and resumes with a new preamble.
  // Without preemption an express frame waits for the preemptable frame to end.
  function automatic int pick_owner();
    bit hold = preempt_hold && preemption_enable;
    bit express_wants = wire_state[EXPRESS] != WIRE_IDLE || has_frame(EXPRESS);
    bit preemptable_wants = cut_pending || has_frame(PREEMPTABLE);

    if (wire_state[EXPRESS] != WIRE_IDLE) return EXPRESS;
    watch_hold(hold);
    if (wire_state[PREEMPTABLE] == WIRE_DATA && preemption_enable && (express_wants || hold) &&
        may_cut()) begin
      cut_fragment(!express_wants);
    end
    if (wire_state[PREEMPTABLE] != WIRE_IDLE) return PREEMPTABLE;
    if (express_wants) return EXPRESS;
    if (preemptable_wants) begin
      if (preempt_hold) begin
        hold_stalls++;
        return -1;
      end
      return PREEMPTABLE;
    end
    return -1;
  endfunction

  function automatic void drain();
    credit += 125;
    while (credit >= 64) begin
      credit -= 64;
      owner = pick_owner();
      if (owner == PREEMPTABLE && has_frame(EXPRESS) && preemption_enable) begin
        express_wait++;
        if (express_wait > longest_express_wait) longest_express_wait = express_wait;
      end else begin
        express_wait = 0;
      end
      if (owner < 0) begin
        credit = 0;
        break;
      end
      send_byte(owner);
    end
  endfunction

  function automatic void take(int m, logic valid, logic ready, logic [7:0] keep, logic last);
    if (valid && ready) begin
      fifo_bytes[m].push_back($countones(keep));
      fifo_last[m].push_back(last);
    end
  endfunction

  initial begin
    underruns = '{0, 0};
    busy_bytes = '{0, 0};
    preemptions = 0;
    hold_cuts = 0;
    hold_deferred = 0;
    hold_in_tail = 0;
    hold_stalls = 0;
    longest_express_wait = 0;
    ready_from = '{0, 0};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear();
      express_tready <= 1'b0;
      preemptable_tready <= 1'b0;
    end else begin
      take(EXPRESS, express_tvalid, express_tready, express_tkeep, express_tlast);
      take(PREEMPTABLE, preemptable_tvalid, preemptable_tready, preemptable_tkeep,
           preemptable_tlast);
      drain();
      express_tready <= fifo_bytes[EXPRESS].size() < FIFO_BEATS && cycle + 1 >= ready_from[EXPRESS];
      preemptable_tready <= fifo_bytes[PREEMPTABLE].size() < FIFO_BEATS &&
          cycle + 1 >= ready_from[PREEMPTABLE];
    end
  end

endmodule
