// Egress schedulers, dequeue and read-slot arbiters, prefetch and serializers.
module mlw_egress
  import mlw_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 16,
    parameter  int unsigned NUM_CLASSES = 8,
    localparam int unsigned NUM_QUEUES  = NUM_PORTS * NUM_CLASSES
) (
    input logic clk,
    input logic rst_n,

    // EGRESS STREAMS
    output logic [NUM_PORTS-1:0] m_axis_tvalid,
    input logic [NUM_PORTS-1:0] m_axis_tready,
    output logic [NUM_PORTS-1:0][BEAT_BITS-1:0] m_axis_tdata,
    output logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] m_axis_tkeep,
    output logic [NUM_PORTS-1:0] m_axis_tlast,
    input logic [NUM_PORTS-1:0] egress_pause,

    // QUEUE STATE
    input count_t [NUM_QUEUES-1:0] queue_frames,
    input entry_desc_t [NUM_QUEUES-1:0] queue_head,
    input logic [NUM_QUEUES-1:0] queue_head_valid,

    // DEQUEUE
    output logic egress_queue_dequeue_valid,
    output queue_id_t egress_queue_dequeue_queue,
    output entry_id_t egress_queue_dequeue_entry,
    input logic queue_egress_response_valid,
    input logic queue_egress_response_done,
    input queue_id_t queue_egress_response_queue,
    input frame_desc_t queue_egress_response_frame,

    // CELL READ
    output logic egress_buffer_read_valid,
    output cell_id_t egress_buffer_read_cell,
    input cell_data_t buffer_egress_data,
    input cell_id_t buffer_egress_link,
    input logic buffer_egress_avoid_valid,
    input bank_id_t buffer_egress_avoid_bank,

    // RELEASE
    output logic egress_queue_release_valid,
    output cell_id_t egress_queue_release_frame,

    // CONFIGURATION
    input quantum_t [NUM_CLASSES-1:0] csr_quantum,

    // STATISTICS
    output logic [NUM_PORTS-1:0] egress_csr_frame
);

  localparam int unsigned PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned PREFETCH_CELLS = 2;
  localparam int unsigned PREFETCH_W = 2;

  // A late refill must win within its lead of LATE_MARGIN beats (4.1 cycles each at line rate).
  // The lead covers the read path and one read of every other port, each of which may be followed
  // by a cycle in which the writer forces the refill's bank. It is capped at six beats, because a
  // larger margin at 16 ports took the read slot from starts and broke the turnover bound.
  localparam int unsigned READ_PATH_CYCLES = 5;  // decision, read, data register, slot, beat
  localparam int unsigned LATE_MARGIN_CAP = 6;
  localparam int unsigned LATE_MARGIN_FULL = (2 * NUM_PORTS + READ_PATH_CYCLES) / 4 + 1;
  localparam int unsigned LATE_MARGIN =
      (LATE_MARGIN_FULL < LATE_MARGIN_CAP) ? LATE_MARGIN_FULL : LATE_MARGIN_CAP;

  // Start reads of a port that has waited DUE_WAIT cycles since its tlast join late refills at
  // the top of the read order, which keeps the gap inside the turnover bound of 43 cycles.
  localparam int unsigned DUE_WAIT = 12;

  typedef logic [PORT_INDEX_W-1:0] port_index_t;

  // PORT SIDE
  logic [NUM_PORTS-1:0] port_dequeue_request;
  logic [NUM_PORTS-1:0] port_dequeue_urgent;
  queue_id_t [NUM_PORTS-1:0] port_dequeue_queue;
  entry_id_t [NUM_PORTS-1:0] port_dequeue_entry;
  logic [NUM_PORTS-1:0] port_read_ready;
  logic [NUM_PORTS-1:0] port_read_urgent;
  logic [NUM_PORTS-1:0] port_read_protected;
  logic [NUM_PORTS-1:0] port_read_late;
  logic [NUM_PORTS-1:0] port_read_due;
  logic [NUM_PORTS-1:0] port_read_pair;
  logic [NUM_PORTS-1:0] port_start_pending;
  cell_id_t [NUM_PORTS-1:0] port_read_cell;
  logic [NUM_PORTS-1:0] port_read_last;
  cell_id_t [NUM_PORTS-1:0] port_read_frame;
  logic [NUM_PORTS-1:0][PREFETCH_W-1:0] port_prefetch_cells;
  logic [NUM_PORTS-1:0] port_return_valid;
  logic [NUM_PORTS-1:0] port_data_valid;

  // DEQUEUE ARBITER
  logic dequeue_grant_valid;
  logic [NUM_PORTS-1:0] dequeue_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  port_index_t dequeue_grant_index;  // the granted port's own request carries its queue
  /* verilator lint_on UNUSEDSIGNAL */
  queue_id_t dequeue_queue_next;
  entry_id_t dequeue_entry_next;

  // READ-SLOT ARBITER
  logic [NUM_PORTS-1:0] read_request;
  logic [NUM_PORTS-1:0] read_protected;
  logic [NUM_PORTS-1:0] read_urgent;
  logic [NUM_PORTS-1:0] top_ready;  // at the top level, whatever the forced bank
  logic [NUM_PORTS-1:0] top_request;
  logic [NUM_PORTS-1:0] top_fresh;
  logic [NUM_PORTS-1:0] top_reenter;
  logic [NUM_PORTS-1:0] top_member;  // holds a place in the age order
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] top_older;  // [i][j]: port i holds the older place
  logic [NUM_PORTS-1:0] top_grant;
  logic top_grant_valid;
  logic lower_grant_valid;
  logic [NUM_PORTS-1:0] lower_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  port_index_t lower_grant_index;  // the one-hot grant is merged with the top level's
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_grant_valid;
  logic [NUM_PORTS-1:0] read_grant;
  port_index_t read_grant_index;
  cell_id_t read_cell_next;
  logic read_last_next;
  cell_id_t read_frame_next;
  port_index_t read_port;
  logic return_valid;
  port_index_t return_port;
  logic data_valid;
  port_index_t data_port;

  // PORTS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_return_valid[p] = return_valid && (return_port == port_index_t'(p));
    assign port_data_valid[p]   = data_valid && (data_port == port_index_t'(p));

    mlw_egress_port #(
        .NUM_CLASSES(NUM_CLASSES),
        .PORT_INDEX (p),
        .LATE_MARGIN(LATE_MARGIN),
        .DUE_WAIT   (DUE_WAIT)
    ) u_port (
        .clk             (clk),
        .rst_n           (rst_n),
        .queue_frames    (queue_frames[p*NUM_CLASSES+:NUM_CLASSES]),
        .queue_head      (queue_head[p*NUM_CLASSES+:NUM_CLASSES]),
        .queue_head_valid(queue_head_valid[p*NUM_CLASSES+:NUM_CLASSES]),
        .csr_quantum     (csr_quantum),
        .egress_pause    (egress_pause[p]),
        .dequeue_request (port_dequeue_request[p]),
        .dequeue_urgent  (port_dequeue_urgent[p]),
        .dequeue_queue   (port_dequeue_queue[p]),
        .dequeue_entry   (port_dequeue_entry[p]),
        .dequeue_grant   (dequeue_grant[p]),
        .response_valid  (queue_egress_response_valid),
        .response_done   (queue_egress_response_done),
        .response_queue  (queue_egress_response_queue),
        .response_frame  (queue_egress_response_frame),
        .read_ready      (port_read_ready[p]),
        .read_urgent     (port_read_urgent[p]),
        .read_protected  (port_read_protected[p]),
        .read_late       (port_read_late[p]),
        .read_due        (port_read_due[p]),
        .read_pair       (port_read_pair[p]),
        .start_pending   (port_start_pending[p]),
        .read_cell       (port_read_cell[p]),
        .read_last       (port_read_last[p]),
        .read_frame      (port_read_frame[p]),
        .prefetch_cells  (port_prefetch_cells[p]),
        .read_grant      (read_grant[p]),
        .return_valid    (port_return_valid[p]),
        .return_link     (buffer_egress_link),
        .data_valid      (port_data_valid[p]),
        .return_data     (buffer_egress_data),
        .m_axis_tvalid   (m_axis_tvalid[p]),
        .m_axis_tready   (m_axis_tready[p]),
        .m_axis_tdata    (m_axis_tdata[p]),
        .m_axis_tkeep    (m_axis_tkeep[p]),
        .m_axis_tlast    (m_axis_tlast[p]),
        .frame_sent      (egress_csr_frame[p])
    );
  end

  // DEQUEUE ARBITER
  // Protected-class choices are urgent. The grant is always taken, so the pointer moves every time.
  mlw_rr_arbiter #(
      .WIDTH(NUM_PORTS)
  ) u_dequeue_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (port_dequeue_request),
      .urgent     (port_dequeue_urgent),
      .advance    (1'b1),
      .grant_valid(dequeue_grant_valid),
      .grant      (dequeue_grant),
      .grant_index(dequeue_grant_index)
  );

  always_comb begin
    dequeue_queue_next = '0;
    dequeue_entry_next = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (dequeue_grant[p]) begin
        dequeue_queue_next = dequeue_queue_next | port_dequeue_queue[p];
        dequeue_entry_next = dequeue_entry_next | port_dequeue_entry[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_queue_dequeue_valid <= 1'b0;
    end else begin
      egress_queue_dequeue_valid <= dequeue_grant_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_queue_dequeue_queue <= '0;
      egress_queue_dequeue_entry <= '0;
    end else if (dequeue_grant_valid) begin
      egress_queue_dequeue_queue <= dequeue_queue_next;
      egress_queue_dequeue_entry <= dequeue_entry_next;
    end
  end

  // READ-SLOT ARBITER
  // The decision for cycle N is made in cycle N-1. A port whose next cell sits in the bank that
  // the writer must have this cycle drops out of the decision. A start is one of the first two
  // cells of a frame. Late refills and the starts of ports that have waited DUE_WAIT cycles form
  // the top level, served oldest first. Below it, protected starts, other starts and every other
  // refill share one round robin.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      top_ready[p] = port_read_ready[p]
          && (port_prefetch_cells[p] < PREFETCH_W'(PREFETCH_CELLS))
          && (port_read_late[p] || port_read_due[p]);
      read_request[p] = port_read_ready[p]
          && (port_prefetch_cells[p] < PREFETCH_W'(PREFETCH_CELLS))
          && !(buffer_egress_avoid_valid
               && (cell_bank(port_read_cell[p]) == buffer_egress_avoid_bank));
    end
  end

  assign top_request = top_ready & read_request;
  assign top_fresh   = top_ready & ~top_member;

  // TOP LEVEL, OLDEST FIRST
  // A port takes its place when its read reaches the top level and keeps it while the forced
  // bank holds the read back. A first start gives its place up at the grant and takes a new one
  // behind every other port, so a port is served at most once ahead of any read already waiting.
  // Ports arriving together are ordered by index.
  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      top_grant[i] = top_request[i];
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (j != i && top_request[j]) begin
          if (top_member[j] && top_member[i] ? top_older[j][i]
              : top_member[j] || (!top_member[i] && (j < i))) begin
            top_grant[i] = 1'b0;
          end
        end
      end
    end
  end

  assign top_grant_valid = (top_request != '0);
  assign top_reenter = top_grant & port_read_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_member <= '0;
    end else begin
      top_member <= top_reenter | ((top_ready | (top_member & port_start_pending)) & ~top_grant);
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_age_row
    for (genvar j = 0; j < NUM_PORTS; j++) begin : g_age_column
      if (i != j) begin : g_pair
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            top_older[i][j] <= 1'b0;
          end else if (top_reenter[i] || top_reenter[j] || top_fresh[i] || top_fresh[j]) begin
            top_older[i][j] <= top_reenter[j]
                || (!top_reenter[i] && top_fresh[j] && (!top_fresh[i] || (i < j)));
          end
        end
      end else begin : g_self
        assign top_older[i][j] = 1'b0;
      end
    end
  end

  // LOWER LEVELS
  assign read_protected = read_request & port_read_protected;
  assign read_urgent = (read_protected != '0) ? read_protected : port_read_urgent;

  mlw_rr_arbiter #(
      .WIDTH(NUM_PORTS)
  ) u_read_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (read_request),
      .urgent     (read_urgent),
      .advance    (!top_grant_valid),
      .grant_valid(lower_grant_valid),
      .grant      (lower_grant),
      .grant_index(lower_grant_index)
  );

  assign read_grant_valid = top_grant_valid || lower_grant_valid;
  assign read_grant = top_grant_valid ? top_grant : lower_grant;

  always_comb begin
    read_grant_index = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (read_grant[p]) begin
        read_grant_index = read_grant_index | port_index_t'(p);
      end
    end
  end

  always_comb begin
    read_cell_next  = '0;
    read_last_next  = 1'b0;
    read_frame_next = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (read_grant[p]) begin
        read_cell_next  = read_cell_next | port_read_cell[p];
        read_last_next  = read_last_next | port_read_last[p];
        read_frame_next = read_frame_next | port_read_frame[p];
      end
    end
  end

  // CELL READ AND RELEASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_buffer_read_valid   <= 1'b0;
      egress_queue_release_valid <= 1'b0;
    end else begin
      egress_buffer_read_valid   <= read_grant_valid;
      egress_queue_release_valid <= read_grant_valid && read_last_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_buffer_read_cell <= '0;
      egress_queue_release_frame <= '0;
      read_port <= '0;
    end else if (read_grant_valid) begin
      egress_buffer_read_cell <= read_cell_next;
      egress_queue_release_frame <= read_frame_next;
      read_port <= read_grant_index;
    end
  end

  // LINK AND DATA RETURN
  // The link word comes from the link RAM in the cycle after the read, and the cell data from the
  // buffer's read register one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid <= 1'b0;
      data_valid   <= 1'b0;
    end else begin
      return_valid <= egress_buffer_read_valid;
      data_valid   <= return_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_port <= '0;
    end else if (egress_buffer_read_valid) begin
      return_port <= read_port;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_port <= '0;
    end else if (return_valid) begin
      data_port <= return_port;
    end
  end

endmodule
