// Formal harness of the small top level, with free ports under the stream and APB rules.
module mlw_tm_formal
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned NUM_CLASSES = 2,
    parameter int unsigned NUM_CELLS = 32,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned CLASS_BITS = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int unsigned TUSER_W = CLASS_BITS + NUM_PORTS,
    localparam int unsigned ADDRESS_W = $clog2(NUM_CELLS),
    localparam int unsigned PORT_INDEX_W = $clog2(NUM_PORTS),
    localparam int unsigned TALLY_W = $clog2(NUM_CELLS + 1)
) (
    input logic clk,

    // INGRESS
    input logic [NUM_PORTS-1:0] s_axis_tvalid,
    input logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] s_axis_tkeep,
    input logic [NUM_PORTS-1:0] s_axis_tlast,
    input logic [NUM_PORTS-1:0][TUSER_W-1:0] s_axis_tuser,

    // EGRESS
    input logic [NUM_PORTS-1:0] m_axis_tready,
    input logic [NUM_PORTS-1:0] egress_pause,

    // APB
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata
);

  // RESET IN THE FIRST CYCLE
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // BLOCK
  // The beat data is tied off. Nothing in the properties reads it, so the staging cells, the
  // data banks and the serializers fall out of the model.
  logic [NUM_PORTS-1:0] s_axis_tready;
  logic [NUM_PORTS-1:0] m_axis_tvalid;
  logic [NUM_PORTS-1:0][BEAT_BITS-1:0] m_axis_tdata;
  logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] m_axis_tkeep;
  logic [NUM_PORTS-1:0] m_axis_tlast;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  mlw_tm #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_CELLS  (NUM_CELLS)
  ) u_tm (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata ('0),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .egress_pause (egress_pause),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  logic running;

  assign running = u_tm.rst_sync_n;

  // STREAM RULES
  logic [NUM_PORTS-1:0] beat_waiting;
  logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] keep_held;
  logic [NUM_PORTS-1:0] last_held;
  logic [NUM_PORTS-1:0][TUSER_W-1:0] user_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_waiting <= '0;
    end else begin
      beat_waiting <= s_axis_tvalid & ~s_axis_tready;
    end
    keep_held <= s_axis_tkeep;
    last_held <= s_axis_tlast;
    user_held <= s_axis_tuser;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_stream
    always_comb begin
      if (rst_n && beat_waiting[port]) begin
        m_valid_held : assume (s_axis_tvalid[port]);
        m_payload_held :
        assume (s_axis_tkeep[port] == keep_held[port] && s_axis_tlast[port] == last_held[port] &&
            s_axis_tuser[port] == user_held[port]);
      end
    end
  end

  // APB RULES
  // A setup phase is followed by an access phase that holds until pready. Writes to RESERVE and
  // CLASS_LIMIT carry at most NUM_CELLS, and every other write is free.
  localparam logic [APB_ADDR_W-1:0] CLASS_LIMIT_BASE = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] RESERVE_BASE = 16'h0400;

  logic apb_access;
  logic [APB_ADDR_W-1:0] paddr_held;
  logic pwrite_held;
  logic [APB_DATA_W-1:0] pwdata_held;
  logic limit_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_access <= 1'b0;
    end else if (psel && !penable) begin
      apb_access <= 1'b1;
    end else if (psel && penable && pready) begin
      apb_access <= 1'b0;
    end
    paddr_held  <= paddr;
    pwrite_held <= pwrite;
    pwdata_held <= pwdata;
  end

  assign limit_write = psel && pwrite && (paddr[15:6] == CLASS_LIMIT_BASE[15:6] ||
      paddr[15:9] == RESERVE_BASE[15:9]);

  always_comb begin
    if (rst_n) begin
      if (apb_access) begin
        m_access_phase : assume (psel && penable);
        m_access_stable :
        assume (paddr == paddr_held && pwrite == pwrite_held && pwdata == pwdata_held);
      end else begin
        m_setup_phase : assume (!penable);
      end
      if (limit_write) begin
        m_sane_limit : assume (32'(pwdata[COUNT_W-1:0]) <= NUM_CELLS);
      end
    end
  end

  // BLOCK SIGNALS
  logic cell_write;
  logic [ADDRESS_W-1:0] write_cell;
  logic [ADDRESS_W-1:0] write_link_cell;
  logic write_first;
  logic write_last;
  logic [PORT_INDEX_W-1:0] slot_port;
  logic ingress_release;
  chain_t ingress_chain;
  logic queue_release;
  chain_t queue_chain;
  logic cell_read;
  logic [ADDRESS_W-1:0] read_cell;
  logic [ADDRESS_W-1:0] read_frame;
  logic walker_return;
  logic [ADDRESS_W-1:0] returned_cell;

  assign cell_write = u_tm.ingress_buffer_write_s1;
  assign write_cell = u_tm.buffer_ingress_cell_s1[ADDRESS_W-1:0];
  assign write_link_cell = u_tm.ingress_buffer_link_cell_s1[ADDRESS_W-1:0];
  assign write_first = u_tm.ingress_admission_cell_s1.first;
  assign write_last = u_tm.ingress_admission_cell_s1.last;
  assign slot_port = PORT_INDEX_W'(u_tm.ingress_admission_cell_s1.port);
  assign ingress_release = u_tm.ingress_buffer_chain_valid_s1;
  assign ingress_chain = u_tm.ingress_buffer_chain_s1;
  assign queue_release = u_tm.queue_buffer_chain_valid;
  assign queue_chain = u_tm.queue_buffer_chain;
  assign cell_read = u_tm.egress_buffer_read_valid;
  assign read_cell = u_tm.egress_buffer_read_cell[ADDRESS_W-1:0];
  assign read_frame = u_tm.egress_queue_release_frame[ADDRESS_W-1:0];
  assign walker_return = u_tm.u_cell_buffer.walker_free_valid;
  assign returned_cell = u_tm.u_cell_buffer.walker_free_cell;

  // SHADOW OF THE CELLS
  // Every cell in use carries the id of its frame, the id of the frame's first cell, so a
  // release finds its cells without walking the links. The frame state is kept at that id.
  typedef enum logic [1:0] {
    FRAME_NONE = 2'd0,
    FRAME_ASSEMBLING = 2'd1,
    FRAME_COMPLETE = 2'd2
  } frame_state_e;

  logic [NUM_CELLS-1:0] in_use;
  logic [NUM_CELLS-1:0][ADDRESS_W-1:0] frame_of;
  frame_state_e [NUM_CELLS-1:0] frame_state;
  frame_cells_t [NUM_CELLS-1:0] frame_size;
  logic [NUM_CELLS-1:0][ADDRESS_W-1:0] frame_last;
  logic [NUM_PORTS-1:0] open_valid;  // the port is assembling a frame
  logic [NUM_PORTS-1:0][ADDRESS_W-1:0] open_frame;

  logic [ADDRESS_W-1:0] write_frame;
  logic [ADDRESS_W-1:0] ingress_head;
  logic [ADDRESS_W-1:0] queue_head;
  logic [NUM_CELLS-1:0] released;

  assign write_frame  = write_first ? write_cell : frame_of[write_link_cell];
  assign ingress_head = ingress_chain.head[ADDRESS_W-1:0];
  assign queue_head   = queue_chain.head[ADDRESS_W-1:0];

  always_comb begin
    for (int unsigned index = 0; index < NUM_CELLS; index++) begin
      released[index] = in_use[index] &&
          ((ingress_release && frame_of[index] == ingress_head) ||
           (queue_release && frame_of[index] == queue_head));
    end
  end

  always_ff @(posedge clk) begin
    if (!running) begin
      in_use <= '0;
      frame_state <= {NUM_CELLS{FRAME_NONE}};
      open_valid <= '0;
    end else begin
      in_use <= (in_use & ~released) | (cell_write ? (NUM_CELLS'(1) << write_cell) : '0);

      if (ingress_release) begin
        frame_state[ingress_head] <= FRAME_NONE;
        open_valid[slot_port] <= 1'b0;
      end
      if (queue_release) begin
        frame_state[queue_head] <= FRAME_NONE;
      end

      if (cell_write) begin
        frame_of[write_cell] <= write_frame;
        frame_last[write_frame] <= write_cell;
        frame_state[write_frame] <= write_last ? FRAME_COMPLETE : FRAME_ASSEMBLING;
        frame_size[write_frame] <= write_first ? frame_cells_t'(1) : frame_size[write_frame] + 1'b1;
        open_valid[slot_port] <= !write_last;
        open_frame[slot_port] <= write_frame;
      end
    end
  end

  // EGRESS READERS
  // A port owns its frame from the dequeue answer until its last cell is read.
  logic [NUM_PORTS-1:0] port_reading;
  logic [NUM_PORTS-1:0][ADDRESS_W-1:0] port_frame;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_reader
    assign port_reading[port] = u_tm.u_egress.g_port[port].u_port.cells_left != '0;
    assign port_frame[port]   = u_tm.u_egress.g_port[port].u_port.frame_id[ADDRESS_W-1:0];
  end

  // CONSERVATION
  // A cell in use is assembling when its frame is open on an ingress port, egressing when an
  // egress port reads its frame, and queued otherwise. These places and the free cells are
  // disjoint by definition, so they sum to NUM_CELLS once the free count matches and every
  // cell in use belongs to a live frame.
  logic [TALLY_W-1:0] free_total;

  always_comb begin
    free_total = '0;
    for (int unsigned index = 0; index < NUM_CELLS; index++) begin
      free_total = free_total + TALLY_W'(!in_use[index]);
    end
  end

  always_comb begin
    if (running) begin
      a_free_count : assert (32'(u_tm.buffer_free_cells) == 32'(free_total));
    end
  end

  for (genvar index = 0; index < NUM_CELLS; index++) begin : g_cell
    always_comb begin
      if (running && in_use[index]) begin
        a_placed : assert (frame_state[frame_of[index]] != FRAME_NONE);
      end
    end
  end

  // OWNERSHIP
  // Free side: the cell that the allocator offers and the cell that the walker returns
  always_comb begin
    if (running) begin
      if (u_tm.buffer_ingress_ready_s1) begin
        a_offer_in_range : assert (32'(u_tm.buffer_ingress_cell_s1) < NUM_CELLS);
        a_offer_free : assert (!in_use[write_cell]);
      end
      if (walker_return) begin
        a_return_free : assert (!in_use[returned_cell]);
      end
    end
  end

  // Ingress: a written cell joins the open frame of its own port behind the frame's last cell
  always_comb begin
    if (running && cell_write) begin
      if (write_first) begin
        a_first_opens : assert (!open_valid[slot_port]);
      end else begin
        a_link_owned :
        assert (open_valid[slot_port] && in_use[write_link_cell] &&
            frame_of[write_link_cell] == open_frame[slot_port] &&
            frame_last[open_frame[slot_port]] == write_link_cell);
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_assembly
    logic [ADDRESS_W-1:0] head;
    logic [ADDRESS_W-1:0] tail;

    assign head = u_tm.u_ingress.frame_head[port][ADDRESS_W-1:0];
    assign tail = u_tm.u_ingress.frame_tail[port][ADDRESS_W-1:0];

    always_comb begin
      if (running) begin
        if (open_valid[port]) begin
          a_open_state : assert (frame_state[open_frame[port]] == FRAME_ASSEMBLING);
          a_open_matches :
          assert (u_tm.u_ingress.frame_cells[port] == frame_size[open_frame[port]] &&
              head == open_frame[port] && tail == frame_last[open_frame[port]]);
        end else begin
          a_closed_matches : assert (u_tm.u_ingress.frame_cells[port] == '0);
        end
      end
    end

    for (genvar other = 0; other < port; other++) begin : g_other
      always_comb begin
        if (running && open_valid[port] && open_valid[other]) begin
          a_open_apart : assert (open_frame[port] != open_frame[other]);
        end
      end
    end
  end

  // Queues: every head names a complete frame of the recorded size
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    logic [ADDRESS_W-1:0] head_frame;

    assign head_frame = u_tm.queue_head[queue].frame.frame[ADDRESS_W-1:0];

    always_comb begin
      if (running && u_tm.queue_head_valid[queue]) begin
        a_head_complete :
        assert (frame_state[head_frame] == FRAME_COMPLETE &&
            u_tm.queue_head[queue].frame.cells == frame_size[head_frame]);
      end
    end
  end

  // Egress: a port reads only a complete frame, and every read cell belongs to it
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_egress
    always_comb begin
      if (running && port_reading[port]) begin
        a_reading_complete : assert (frame_state[port_frame[port]] == FRAME_COMPLETE);
      end
    end
  end

  always_comb begin
    if (running && cell_read) begin
      a_read_owned :
      assert (in_use[read_cell] && frame_of[read_cell] == read_frame &&
          frame_state[read_frame] == FRAME_COMPLETE);
    end
  end

  // Releases: a chain is exactly the cells of one frame
  always_comb begin
    if (running) begin
      if (ingress_release) begin
        a_ingress_chain :
        assert (open_valid[slot_port] && open_frame[slot_port] == ingress_head &&
            ingress_chain.cells == frame_size[ingress_head] &&
            ingress_chain.tail[ADDRESS_W-1:0] == frame_last[ingress_head]);
      end
      if (queue_release) begin
        a_queue_chain :
        assert (frame_state[queue_head] == FRAME_COMPLETE &&
            queue_chain.cells == frame_size[queue_head] &&
            queue_chain.tail[ADDRESS_W-1:0] == frame_last[queue_head]);
      end
      if (ingress_release && queue_release) begin
        a_two_chains : assert (ingress_head != queue_head);
      end
    end
  end

  // DEPTH REACHED
  always_comb begin
    if (running) begin
      c_write : cover (cell_write);
      c_frame_queued : cover (u_tm.replicator_queue_append_valid);
      c_pushout : cover (u_tm.admission_queue_pushout_valid);
      c_frame_read : cover (cell_read);
      c_last_read : cover (u_tm.egress_queue_release_valid);
      c_frame_freed : cover (queue_release);
    end
  end

endmodule
