// Bound checker of the egress scheduler and reader.
module mlw_egress_checker
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // STREAMS
    input logic [NUM_PORTS-1:0] m_axis_tvalid,
    input logic [NUM_PORTS-1:0] m_axis_tready,
    input logic [NUM_PORTS-1:0][BEAT_BITS-1:0] m_axis_tdata,
    input logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] m_axis_tkeep,
    input logic [NUM_PORTS-1:0] m_axis_tlast,
    input logic [NUM_PORTS-1:0] egress_pause,

    // QUEUE STATE
    input count_t [NUM_QUEUES-1:0] queue_frames,
    input entry_desc_t [NUM_QUEUES-1:0] queue_head,
    input logic [NUM_QUEUES-1:0] queue_head_valid,

    // DEQUEUE
    input logic egress_queue_dequeue_valid,
    input queue_id_t egress_queue_dequeue_queue,
    input entry_id_t egress_queue_dequeue_entry,
    input logic queue_egress_response_valid,
    input logic queue_egress_response_done,
    input queue_id_t queue_egress_response_queue,
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_desc_t queue_egress_response_frame,  // the multicast flag is not checked here
    /* verilator lint_on UNUSEDSIGNAL */

    // CELL READ AND RELEASE
    input logic egress_buffer_read_valid,
    input cell_id_t egress_buffer_read_cell,
    input logic buffer_egress_avoid_valid,
    input bank_id_t buffer_egress_avoid_bank,
    input logic egress_queue_release_valid,
    input cell_id_t egress_queue_release_frame,

    // CONFIGURATION AND STATISTICS
    input quantum_t [NUM_CLASSES-1:0] csr_quantum,
    input logic [NUM_PORTS-1:0] egress_csr_frame,

    // INTERNAL
    input logic [NUM_PORTS-1:0] dequeue_grant,
    input logic [NUM_PORTS-1:0] read_grant,
    input logic [NUM_PORTS-1:0] read_request,
    input logic [NUM_PORTS-1:0] top_ready,
    input logic [PORT_INDEX_W-1:0] read_port,
    input logic return_valid,
    input logic [PORT_INDEX_W-1:0] return_port,
    input logic [NUM_PORTS-1:0][1:0] port_prefetch_cells
);

  localparam int unsigned PREFETCH_CELLS = 2;

  int unsigned failures = 0;  // read by testbenches that run past the first error
  localparam int unsigned PROTECTED_CLASS = NUM_CLASSES - 1;

  logic [NUM_QUEUES-1:0] eligible;
  logic [NUM_QUEUES-1:0] eligible_previous;
  entry_desc_t [NUM_QUEUES-1:0] head_previous;

  logic [NUM_PORTS-1:0] outstanding;
  frame_cells_t [NUM_PORTS-1:0] cells_left;
  cell_id_t [NUM_PORTS-1:0] frame_id;
  logic [NUM_PORTS-1:0] first_read;
  logic [NUM_PORTS-1:0] awaiting_first_beat;
  frame_cells_t [NUM_PORTS-1:0] frame_cells;
  frame_cells_t [NUM_PORTS-1:0] cells_returned;

  logic read_last_expected;
  int unsigned dequeue_port;
  int unsigned response_port;

  assign dequeue_port = int'(egress_queue_dequeue_queue) / NUM_CLASSES;
  assign response_port = int'(queue_egress_response_queue) / NUM_CLASSES;
  assign read_last_expected = egress_buffer_read_valid && (cells_left[read_port] == frame_cells_t'(1));

  // QUEUE STATE SEEN BY THE CHOICE
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      eligible[q] = (queue_frames[q] != '0) && queue_head_valid[q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_previous <= '0;
      head_previous <= '0;
    end else begin
      eligible_previous <= eligible;
      head_previous <= queue_head;
    end
  end

  // PORT MODEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      cells_left <= '0;
      frame_id <= '0;
      first_read <= '0;
    end else begin
      if (queue_egress_response_valid) begin
        outstanding[response_port] <= 1'b0;
        if (queue_egress_response_done) begin
          cells_left[response_port] <= queue_egress_response_frame.cells;
          frame_id[response_port]   <= queue_egress_response_frame.frame;
          first_read[response_port] <= 1'b1;
        end
      end
      if (egress_queue_dequeue_valid) begin
        outstanding[dequeue_port] <= 1'b1;
      end
      if (egress_buffer_read_valid) begin
        cells_left[read_port] <= cells_left[read_port] - 1'b1;
        first_read[read_port] <= 1'b0;
      end
    end
  end

  // CELLS HELD AT THE FIRST BEAT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_first_beat <= '0;
      frame_cells <= '0;
      cells_returned <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (m_axis_tvalid[p]) begin
          awaiting_first_beat[p] <= 1'b0;
        end
      end
      if (return_valid) begin
        cells_returned[return_port] <= cells_returned[return_port] + 1'b1;
      end
      if (queue_egress_response_valid && queue_egress_response_done) begin
        awaiting_first_beat[response_port] <= 1'b1;
        frame_cells[response_port] <= queue_egress_response_frame.cells;
        cells_returned[response_port] <= '0;
      end
    end
  end

  // RESPONSE TIMING
  assert property (@(posedge clk) disable iff (!rst_n) queue_egress_response_valid == $past(
      egress_queue_dequeue_valid
  ))
  else begin
    failures++;
    $error("dequeue response not in the cycle after its request");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    queue_egress_response_valid |-> queue_egress_response_queue == $past(
      egress_queue_dequeue_queue
  ))
  else begin
    failures++;
    $error("dequeue response names another queue");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    queue_egress_response_valid && queue_egress_response_done
      |-> queue_egress_response_frame.cells != '0
          && 32'(queue_egress_response_frame.cells) * CELL_BYTES
             >= 32'(queue_egress_response_frame.bytes)
          && 32'(queue_egress_response_frame.cells - 1'b1) * CELL_BYTES
             < 32'(queue_egress_response_frame.bytes))
  else begin
    failures++;
    $error("dequeued frame has inconsistent cells and bytes");
  end

  // DEQUEUE REQUESTS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dequeue_grant))
  else begin
    failures++;
    $error("two dequeue grants in one cycle");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    egress_queue_dequeue_valid |-> dequeue_port < NUM_PORTS && !outstanding[dequeue_port])
  else begin
    failures++;
    $error("second dequeue request outstanding on one port");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    egress_queue_dequeue_valid |-> eligible_previous[egress_queue_dequeue_queue]
      && head_previous[egress_queue_dequeue_queue].entry == egress_queue_dequeue_entry)
  else begin
    failures++;
    $error("dequeue request names a queue or head that was not eligible at the choice");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    egress_queue_dequeue_valid && (int'(egress_queue_dequeue_queue) % NUM_CLASSES != PROTECTED_CLASS)
      |-> !eligible_previous[dequeue_port*NUM_CLASSES+PROTECTED_CLASS])
  else begin
    failures++;
    $error("lower class chosen over an eligible protected-class frame");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    egress_queue_dequeue_valid && queue_egress_response_valid && queue_egress_response_done
      |-> dequeue_port != response_port)
  else begin
    failures++;
    $error("port chose before its dequeue answer");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    queue_egress_response_valid && queue_egress_response_done |-> cells_left[response_port] == '0)
  else begin
    failures++;
    $error("frame started before the previous frame was read");
  end

  // CELL READS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_grant))
  else begin
    failures++;
    $error("two read grants in one cycle");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    egress_buffer_read_valid |-> cells_left[read_port] != '0)
  else begin
    failures++;
    $error("read beyond the last cell of a frame");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    egress_buffer_read_valid && first_read[read_port] |-> egress_buffer_read_cell == frame_id[read_port])
  else begin
    failures++;
    $error("first read is not the frame's first cell");
  end

  assert property (@(posedge clk) disable iff (!rst_n) egress_buffer_read_valid && $past(
      buffer_egress_avoid_valid
  ) |-> cell_bank(
      egress_buffer_read_cell
  ) != $past(
      buffer_egress_avoid_bank
  ))
  else begin
    failures++;
    $error("read of a cell in the avoided bank");
  end

  // LATE REFILL BOUND
  // A read waiting at the top level is passed at most once by every other port, and once more for
  // each decision in which the forced bank holds it back.
  int unsigned top_passed[NUM_PORTS];
  int unsigned top_blocked[NUM_PORTS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        top_passed[p]  <= 0;
        top_blocked[p] <= 0;
      end
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (!top_ready[p] || read_grant[p]) begin
          top_passed[p]  <= 0;
          top_blocked[p] <= 0;
        end else begin
          top_passed[p]  <= top_passed[p] + ((read_grant != '0) ? 1 : 0);
          top_blocked[p] <= top_blocked[p] + (read_request[p] ? 0 : 1);
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_top
    assert property (@(posedge clk) disable iff (!rst_n)
      top_passed[p] <= NUM_PORTS - 1 + top_blocked[p])
    else begin
      failures++;
      $error("port %0d passed %0d times at the top level with %0d forced-bank decisions", p,
             top_passed[p], top_blocked[p]);
    end
  end

  // RELEASES
  assert property (@(posedge clk) disable iff (!rst_n)
    egress_queue_release_valid == read_last_expected)
  else begin
    failures++;
    $error("release not exactly at the last cell read of a copy");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    egress_queue_release_valid |-> egress_queue_release_frame == frame_id[read_port])
  else begin
    failures++;
    $error("release names another frame");
  end

  // CONFIGURATION
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    assert property (@(posedge clk) disable iff (!rst_n) 32'(csr_quantum[c]) >= MAX_FRAME_BYTES)
    else begin
      failures++;
      $error("quantum below one maximum frame");
    end
  end

  // PER PORT
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid[p])
    else begin
      failures++;
      $error("tvalid in reset");
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid[p] && !m_axis_tready[p]
        |=> m_axis_tvalid[p]
            && $stable(
        m_axis_tdata[p]
    ) && $stable(
        m_axis_tkeep[p]
    ) && $stable(
        m_axis_tlast[p]
    ))
    else begin
      failures++;
      $error("egress beat changed while stalled");
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid[p] && !m_axis_tlast[p] |-> m_axis_tkeep[p] == '1)
    else begin
      failures++;
      $error("partial tkeep before tlast");
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid[p] && m_axis_tlast[p]
        |-> m_axis_tkeep[p][0] && ((m_axis_tkeep[p] & (m_axis_tkeep[p] + 1'b1)) == '0))
    else begin
      failures++;
      $error("last tkeep not of the form 2^n - 1");
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      egress_csr_frame[p] == (m_axis_tvalid[p] && m_axis_tready[p] && m_axis_tlast[p]))
    else begin
      failures++;
      $error("frame statistic not at the tlast beat");
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid[p] && awaiting_first_beat[p]
        |-> (cells_returned[p] >= 2) || (cells_returned[p] == frame_cells[p]))
    else begin
      failures++;
      $error("first beat before two cells, or the whole frame, were held");
    end

    assert property (@(posedge clk) disable iff (!rst_n) dequeue_grant[p] |-> !egress_pause[p])
    else begin
      failures++;
      $error("port chose while paused");
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      32'(port_prefetch_cells[p]) <= PREFETCH_CELLS)
    else begin
      failures++;
      $error("prefetch overflow");
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      read_grant[p] |-> 32'(port_prefetch_cells[p]) < PREFETCH_CELLS)
    else begin
      failures++;
      $error("read granted to a port without prefetch space");
    end
  end

endmodule

bind mlw_egress mlw_egress_checker #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CLASSES(NUM_CLASSES)
) u_egress_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .m_axis_tvalid              (m_axis_tvalid),
    .m_axis_tready              (m_axis_tready),
    .m_axis_tdata               (m_axis_tdata),
    .m_axis_tkeep               (m_axis_tkeep),
    .m_axis_tlast               (m_axis_tlast),
    .egress_pause               (egress_pause),
    .queue_frames               (queue_frames),
    .queue_head                 (queue_head),
    .queue_head_valid           (queue_head_valid),
    .egress_queue_dequeue_valid (egress_queue_dequeue_valid),
    .egress_queue_dequeue_queue (egress_queue_dequeue_queue),
    .egress_queue_dequeue_entry (egress_queue_dequeue_entry),
    .queue_egress_response_valid(queue_egress_response_valid),
    .queue_egress_response_done (queue_egress_response_done),
    .queue_egress_response_queue(queue_egress_response_queue),
    .queue_egress_response_frame(queue_egress_response_frame),
    .egress_buffer_read_valid   (egress_buffer_read_valid),
    .egress_buffer_read_cell    (egress_buffer_read_cell),
    .buffer_egress_avoid_valid  (buffer_egress_avoid_valid),
    .buffer_egress_avoid_bank   (buffer_egress_avoid_bank),
    .egress_queue_release_valid (egress_queue_release_valid),
    .egress_queue_release_frame (egress_queue_release_frame),
    .csr_quantum                (csr_quantum),
    .egress_csr_frame           (egress_csr_frame),
    .dequeue_grant              (dequeue_grant),
    .read_grant                 (read_grant),
    .read_request               (read_request),
    .top_ready                  (top_ready),
    .read_port                  (read_port),
    .return_valid               (data_valid),
    .return_port                (data_port),
    .port_prefetch_cells        (port_prefetch_cells)
);
