module mlw_ingress_mac
  import mlw_tb_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned CLASS_BITS = 3,
  localparam int unsigned TUSER_W = CLASS_BITS + NUM_PORTS
) (
  input logic clk,
  input int port,
  input logic rst_n,
  input logic enable,
  input longint cycle,
  output logic idle,
  output int peak_fill,
  output logic tvalid,
  input logic tready,
  output logic [63:0] tdata,
  output logic [7:0] tkeep,
  output logic tlast,
  output logic [TUSER_W-1:0] tuser
);

  // One copy of the code for all ports
  /* verilator no_inline_module */

  typedef enum int {
    WIRE_IDLE,
    WIRE_PREAMBLE,
    WIRE_DATA,
    WIRE_GAP
  } wire_state_e;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0] keep;
    logic last;
    logic [TUSER_W-1:0] user;
  } beat_t;

  beat_t fifo[$];
  mlw_frame current;
  wire_state_e wire_state;
  int wire_count;
  int byte_index;
  int credit;
  int beat_index;
  bit bursting;
  mlw_random junk;

  // BEAT FORMATION
  function automatic void push_beat(int beat);
    beat_t b;
    b.data = beat_data(current.port, current.seq, current.length, beat);
    b.keep = beat_keep(current.length, beat);
    b.last = (beat == beat_count(current.length) - 1);
    if (beat == current.keep_fault_beat) b.keep = current.keep_fault_value;
    if (beat == 0)
      b.user = TUSER_W'({current.class_id[CLASS_BITS-1:0], current.dest[NUM_PORTS-1:0]});
    else begin
      if (junk == null) junk = new(longint'(port) + 77);
      b.user = TUSER_W'(junk.next32());
    end
    if (fifo.size() >= setup.receive_fifo_beats) begin
      fail($sformatf(
           "ingress MAC %0d: receive FIFO of %0d beats overflowed at cycle %0d (%s)",
           port,
           setup.receive_fifo_beats,
           cycle,
           frame_name(
               current
           )
           ));
    end
    fifo.push_back(b);
    if (fifo.size() > peak_fill) peak_fill = fifo.size();
  endfunction

  // Unpaced: one beat per cycle while the FIFO has room
  function automatic void burst_step();
    if (current == null) begin
      current = traffic.next_frame(port);
      beat_index = 0;
    end
    if (current != null && fifo.size() < setup.receive_fifo_beats) begin
      push_beat(beat_index);
      beat_index++;
      if (beat_index == beat_count(current.length)) current = null;
    end
    bursting = current != null;
  endfunction

  // Paced: 125 bytes every 64 cycles, with preamble and inter-frame gap on the wire
  function automatic void wire_step();
    credit += 125;
    while (credit >= 64) begin
      credit -= 64;
      case (wire_state)
        WIRE_IDLE: begin
          current = traffic.next_frame(port);
          if (current == null) begin
            credit = 0;
            break;
          end
          wire_state = WIRE_PREAMBLE;
          wire_count = 7;
        end
        WIRE_PREAMBLE: begin
          wire_count--;
          if (wire_count == 0) begin
            wire_state = WIRE_DATA;
            byte_index = 0;
          end
        end
        WIRE_DATA: begin
          byte_index++;
          if (byte_index % 8 == 0 || byte_index == current.length) push_beat((byte_index - 1) / 8);
          if (byte_index == current.length) begin
            wire_state = WIRE_GAP;
            wire_count = 12 + current.gap_bytes;
            current = null;
          end
        end
        default: begin
          wire_count--;
          if (wire_count == 0) wire_state = WIRE_IDLE;
        end
      endcase
    end
  endfunction

  function automatic void clear();
    fifo.delete();
    current = null;
    bursting = 1'b0;
    wire_state = WIRE_IDLE;
    credit = 0;
    beat_index = 0;
    peak_fill = 0;
  endfunction

  function automatic void step();
    if (tvalid && tready) void'(fifo.pop_front());
    if (enable) begin
      if (!bursting && traffic.paced) wire_step();
      else burst_step();
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear();
      tvalid <= 1'b0;
      idle   <= 1'b1;
    end else begin
      step();
      if (fifo.size() != 0) begin
        tvalid <= 1'b1;
        tdata  <= fifo[0].data;
        tkeep  <= fifo[0].keep;
        tlast  <= fifo[0].last;
        tuser  <= fifo[0].user;
      end else begin
        tvalid <= 1'b0;
      end
      idle <= fifo.size() == 0 && current == null && !bursting && !traffic.running &&
          traffic.directed[port].items.size() == 0 && wire_state inside {WIRE_IDLE, WIRE_GAP};
    end
  end

endmodule
