module mlw_egress_mac
  import mlw_tb_pkg::*;
(
  input logic clk,
  input int port,
  input logic rst_n,
  input longint cycle,
  input logic tvalid,
  output logic tready,
  input logic [7:0] tkeep,
  input logic tlast,
  output int peak_fill
);

  // One copy of the code for all ports
  /* verilator no_inline_module */

  typedef enum int {
    TX_IDLE,
    TX_PREAMBLE,
    TX_DATA,
    TX_GAP
  } tx_state_e;

  int fifo_bytes[$];
  bit fifo_last[$];
  tx_state_e tx_state;
  int tx_count;
  int credit;
  bit receiving;
  mlw_random rng;

  // Transmit at 1 Gb/s from the FIFO, and fail on an empty FIFO inside a frame
  function automatic void drain();
    credit += 125;
    while (credit >= 64) begin
      credit -= 64;
      case (tx_state)
        TX_IDLE: begin
          if (fifo_bytes.size() == 0) begin
            credit = 0;
            break;
          end
          tx_state = TX_PREAMBLE;
          tx_count = 7;
        end
        TX_PREAMBLE: begin
          tx_count--;
          if (tx_count == 0) tx_state = TX_DATA;
        end
        TX_DATA: begin
          if (fifo_bytes.size() == 0) begin
            fail($sformatf(
                 "egress MAC %0d: transmit FIFO ran empty inside a frame at cycle %0d", port, cycle
                 ));
          end
          fifo_bytes[0]--;
          if (fifo_bytes[0] == 0) begin
            void'(fifo_bytes.pop_front());
            if (fifo_last.pop_front()) begin
              tx_state = TX_GAP;
              tx_count = 12;
            end
          end
        end
        default: begin
          tx_count--;
          if (tx_count == 0) tx_state = TX_IDLE;
        end
      endcase
    end
  endfunction

  function automatic void clear();
    fifo_bytes.delete();
    fifo_last.delete();
    tx_state = TX_IDLE;
    credit = 0;
    receiving = 1'b0;
    peak_fill = 0;
  endfunction

  // Returns tready for the next cycle
  function automatic bit step();
    mlw_sink_mode_e mode;
    int depth;
    bit ready;
    if (rng == null) rng = new(longint'(port) + 991);
    mode  = setup.sink_mode[port];
    depth = (mode == SINK_MAC_DEEP) ? setup.deep_sink_beats : setup.mac_sink_beats;

    // An eight-beat sink never sees tvalid drop inside a frame while it is ready
    if (mode == SINK_MAC && receiving && tready && !tvalid) begin
      fail($sformatf(
           "egress %0d: tvalid low inside a frame at cycle %0d while tready was high", port, cycle
           ));
    end

    if (tvalid && tready) begin
      receiving = !tlast;
      if (mode != SINK_PLAIN) begin
        fifo_bytes.push_back($countones(tkeep));
        fifo_last.push_back(tlast);
      end
    end
    if (mode != SINK_PLAIN) drain();
    if (fifo_bytes.size() > peak_fill) peak_fill = fifo_bytes.size();

    // Extra backpressure only while two beats are left to drain, so it cannot starve the MAC
    if (mode == SINK_PLAIN) return rng.chance(setup.plain_ready_percent);
    ready = fifo_bytes.size() < depth;
    if (fifo_bytes.size() >= 2 && rng.chance(setup.backpressure_percent[port])) ready = 1'b0;
    return ready;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear();
      tready <= 1'b0;
    end else begin
      tready <= step();
    end
  end

endmodule
