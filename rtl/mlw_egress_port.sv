// One egress port: frame choice, dequeue request, cell cursor and serializer.
module mlw_egress_port
  import mlw_pkg::*;
#(
    parameter  int unsigned NUM_CLASSES = 8,
    parameter  int unsigned PORT_INDEX  = 0,
    parameter  int unsigned LATE_MARGIN = 6,
    parameter  int unsigned DUE_WAIT    = 12,
    localparam int unsigned PREFETCH_W  = 2
) (
    input logic clk,
    input logic rst_n,

    // QUEUE STATE
    input count_t [NUM_CLASSES-1:0] queue_frames,
    input entry_desc_t [NUM_CLASSES-1:0] queue_head,
    input logic [NUM_CLASSES-1:0] queue_head_valid,
    input quantum_t [NUM_CLASSES-1:0] csr_quantum,
    input logic egress_pause,

    // DEQUEUE
    output logic dequeue_request,
    output logic dequeue_urgent,
    output queue_id_t dequeue_queue,
    output entry_id_t dequeue_entry,
    input logic dequeue_grant,
    input logic response_valid,
    input logic response_done,
    input queue_id_t response_queue,
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_desc_t response_frame,  // a multicast copy is read like any other
    /* verilator lint_on UNUSEDSIGNAL */

    // CELL READ
    output logic read_ready,
    output logic read_urgent,
    output logic read_protected,
    output logic read_late,
    output logic read_due,
    output logic read_pair,  // a first start, with the second to follow
    output logic start_pending,  // the first start is read and the second is not
    output cell_id_t read_cell,
    output logic read_last,
    output cell_id_t read_frame,
    output logic [PREFETCH_W-1:0] prefetch_cells,
    input logic read_grant,
    input logic return_valid,
    input cell_id_t return_link,
    input logic data_valid,
    input cell_data_t return_data,

    // STREAM
    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic [BEAT_BITS-1:0] m_axis_tdata,
    output logic [BEAT_BYTES-1:0] m_axis_tkeep,
    output logic m_axis_tlast,
    output logic frame_sent
);

  localparam int unsigned QUEUE_BASE = PORT_INDEX * NUM_CLASSES;
  localparam int unsigned URGENT_CELLS = 2;
  localparam int unsigned WAIT_W = $clog2(DUE_WAIT + 1);

  typedef enum logic [1:0] {
    PORT_CHOOSE = 2'd0,
    PORT_WAIT   = 2'd1,
    PORT_SEND   = 2'd2
  } port_state_e;

  port_state_e state;
  queue_id_t pending_queue;
  logic pending_protected;
  logic choosing;
  logic response_mine;
  logic frame_start;

  logic choice_valid;
  class_id_t choice_class;
  entry_id_t choice_entry;

  cell_id_t frame_id;
  frame_cells_t cells_left;
  cell_id_t next_cell;
  logic next_valid;
  logic [1:0] urgent_left;
  logic refill_late;
  logic frame_started;

  logic start_waiting;
  logic [WAIT_W-1:0] start_wait;  // saturates at DUE_WAIT
  logic start_due;

  // FRAME CHOICE
  mlw_drr_scheduler #(
      .NUM_CLASSES(NUM_CLASSES)
  ) u_scheduler (
      .clk             (clk),
      .rst_n           (rst_n),
      .queue_frames    (queue_frames),
      .queue_head      (queue_head),
      .queue_head_valid(queue_head_valid),
      .csr_quantum     (csr_quantum),
      .choice_valid    (choice_valid),
      .choice_class    (choice_class),
      .choice_entry    (choice_entry),
      .choice_taken    (dequeue_grant),
      .outcome_valid   (response_mine),
      .outcome_done    (response_done),
      .outcome_bytes   (response_frame.bytes)
  );

  // DEQUEUE REQUEST
  // The port chooses in the cycle its tlast beat is accepted, so the next frame's dequeue goes
  // out one cycle sooner.
  assign choosing = (state == PORT_CHOOSE) || ((state == PORT_SEND) && frame_sent);
  assign dequeue_request = choosing && !egress_pause && choice_valid;
  assign dequeue_urgent = (choice_class == class_id_t'(NUM_CLASSES - 1));
  assign dequeue_queue = queue_id_t'(QUEUE_BASE) + queue_id_t'(choice_class);
  assign dequeue_entry = choice_entry;

  // A port has one request in flight, and queues belong to one port, so the queue names the port.
  assign response_mine = response_valid && (state == PORT_WAIT) && (response_queue == pending_queue);
  assign frame_start = response_mine && response_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_queue <= '0;
      pending_protected <= 1'b0;
    end else if (dequeue_grant) begin
      pending_queue <= dequeue_queue;
      pending_protected <= dequeue_urgent;
    end
  end

  // PORT STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PORT_CHOOSE;
    end else begin
      unique case (state)
        PORT_CHOOSE: begin
          if (dequeue_grant) begin
            state <= PORT_WAIT;
          end
        end
        PORT_WAIT: begin
          if (response_mine) begin
            state <= response_done ? PORT_SEND : PORT_CHOOSE;
          end
        end
        PORT_SEND: begin
          if (dequeue_grant) begin
            state <= PORT_WAIT;
          end else if (frame_sent) begin
            state <= PORT_CHOOSE;
          end
        end
        default: begin
          state <= PORT_CHOOSE;
        end
      endcase
    end
  end

  // CELL CURSOR
  // A done answer makes the frame's first cell a read candidate in the same cycle.
  assign read_ready = next_valid || frame_start;
  assign read_cell = frame_start ? response_frame.frame : next_cell;
  assign read_urgent = frame_start || (urgent_left != '0);
  assign read_protected = read_urgent && pending_protected;
  assign read_late = refill_late && !read_urgent;
  assign read_due = read_urgent && start_due;
  assign read_pair = frame_start ? (response_frame.cells != frame_cells_t'(1))
      : ((urgent_left == 2'(URGENT_CELLS)) && (cells_left != frame_cells_t'(1)));
  assign start_pending = (urgent_left == 2'(URGENT_CELLS - 1)) && (cells_left != '0);
  assign read_last = frame_start ? (response_frame.cells == frame_cells_t'(1))
      : (cells_left == frame_cells_t'(1));
  assign read_frame = frame_start ? response_frame.frame : frame_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_id <= '0;
    end else if (frame_start) begin
      frame_id <= response_frame.frame;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_left <= '0;
    end else if (frame_start) begin
      cells_left <= response_frame.cells - frame_cells_t'(read_grant);
    end else if (read_grant) begin
      cells_left <= cells_left - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_left <= '0;
    end else if (frame_start) begin
      urgent_left <= read_grant ? 2'(URGENT_CELLS - 1) : 2'(URGENT_CELLS);
    end else if (read_grant && (urgent_left != '0)) begin
      urgent_left <= urgent_left - 1'b1;
    end
  end

  // The link word arrives the cycle after the read, a cycle ahead of the data, and is registered
  // here, so the port is not a read candidate in between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
      next_cell  <= '0;
    end else if (read_grant) begin
      next_valid <= 1'b0;
    end else if (frame_start) begin
      next_valid <= 1'b1;
      next_cell  <= response_frame.frame;
    end else if (return_valid && (cells_left != '0)) begin
      next_valid <= 1'b1;
      next_cell  <= return_link;
    end
  end

  // START WAIT
  // Counts from the tlast that ended the previous frame, or from the choice on an idle port, to
  // the first beat. The due flag is registered, so its compare stays off the read-slot path and
  // it runs one cycle behind the count.
  assign start_waiting = (state == PORT_WAIT)
      || ((state == PORT_SEND) && !frame_started)
      || ((state == PORT_CHOOSE) && choice_valid && !egress_pause);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_wait <= '0;
    end else if (!start_waiting) begin
      start_wait <= '0;
    end else if (start_wait != WAIT_W'(DUE_WAIT)) begin
      start_wait <= start_wait + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_due <= 1'b0;
    end else begin
      start_due <= start_waiting && (start_wait >= WAIT_W'(DUE_WAIT - 1));
    end
  end

  // PREFETCH AND SERIALIZER
  mlw_egress_serializer #(
      .LATE_MARGIN(LATE_MARGIN)
  ) u_serializer (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_start   (frame_start),
      .frame_cells   (response_frame.cells),
      .frame_bytes   (response_frame.bytes),
      .frame_sent    (frame_sent),
      .frame_started (frame_started),
      .cell_reserve  (read_grant),
      .cell_valid    (data_valid),
      .cell_data     (return_data),
      .prefetch_cells(prefetch_cells),
      .refill_late   (refill_late),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast)
  );

endmodule
