// Block-level cell ownership: every cell in use belongs to exactly one frame and one place.
module mlw_tm_ownership_checker
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned NUM_CELLS = 4096,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES,
    localparam int unsigned ADDRESS_W = $clog2(NUM_CELLS),
    localparam int unsigned PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // CELL BUFFER
    input logic buffer_ingress_ready_s1,
    input cell_id_t buffer_ingress_cell_s1,
    input logic walker_free_valid,
    input logic [ADDRESS_W-1:0] walker_free_cell,
    input count_t buffer_free_cells,

    // INGRESS
    input logic ingress_buffer_write_s1,
    input slot_cell_t ingress_admission_cell_s1,
    input cell_id_t ingress_buffer_link_cell_s1,
    input logic ingress_buffer_chain_valid_s1,
    input chain_t ingress_buffer_chain_s1,
    input frame_cells_t [NUM_PORTS-1:0] ingress_frame_cells,
    input cell_id_t [NUM_PORTS-1:0] ingress_frame_head,
    input cell_id_t [NUM_PORTS-1:0] ingress_frame_tail,

    // QUEUES
    input entry_desc_t [NUM_QUEUES-1:0] queue_head,
    input logic [NUM_QUEUES-1:0] queue_head_valid,
    input logic queue_buffer_chain_valid,
    input chain_t queue_buffer_chain,

    // EGRESS
    input logic egress_buffer_read_valid,
    input cell_id_t egress_buffer_read_cell,
    input cell_id_t egress_queue_release_frame
);

  typedef enum logic [1:0] {
    FRAME_NONE = 2'd0,
    FRAME_ASSEMBLING = 2'd1,
    FRAME_COMPLETE = 2'd2
  } frame_state_e;

  typedef logic [ADDRESS_W-1:0] address_t;

  /* verilator lint_off PROCASSINIT */
  bit armed = 1'b0;  // set by the first reset, because the state before it is random
  /* verilator lint_on PROCASSINIT */

  // EGRESS READERS
  // A port owns its frame from the dequeue answer until its last cell is read. The port state
  // is reached by name from the bound top, because the bind cannot build a per-port array.
  logic [NUM_PORTS-1:0] port_reading;
  address_t [NUM_PORTS-1:0] port_frame;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_reader
    assign port_reading[port] = u_egress.g_port[port].u_port.cells_left != '0;
    assign port_frame[port]   = address_t'(u_egress.g_port[port].u_port.frame_id);
  end

  // SHADOW OF THE CELLS
  // Every cell in use carries the id of its frame, the id of the frame's first cell, so a
  // release finds its cells without walking the links. The frame state is kept at that id.
  logic in_use[NUM_CELLS];
  address_t frame_of[NUM_CELLS];
  frame_state_e frame_state[NUM_CELLS];
  frame_cells_t frame_size[NUM_CELLS];
  address_t frame_last[NUM_CELLS];
  logic [NUM_PORTS-1:0] open_valid;  // the port is assembling a frame
  address_t open_frame[NUM_PORTS];
  count_t used_cells;
  count_t complete_cells;  // cells of frames whose last cell is written

  address_t write_cell;
  address_t write_link;
  address_t write_frame;
  logic [PORT_INDEX_W-1:0] slot_port;
  address_t ingress_head;
  address_t queue_head_cell;
  count_t released_cells;

  assign write_cell = address_t'(buffer_ingress_cell_s1);
  assign write_link = address_t'(ingress_buffer_link_cell_s1);
  assign write_frame = ingress_admission_cell_s1.first ? write_cell : frame_of[write_link];
  assign slot_port = PORT_INDEX_W'(ingress_admission_cell_s1.port);
  assign ingress_head = address_t'(ingress_buffer_chain_s1.head);
  assign queue_head_cell = address_t'(queue_buffer_chain.head);

  always_comb begin
    released_cells = '0;
    if (ingress_buffer_chain_valid_s1 || queue_buffer_chain_valid) begin
      for (int unsigned index = 0; index < NUM_CELLS; index++) begin
        if (in_use[index] &&
            ((ingress_buffer_chain_valid_s1 && frame_of[index] == ingress_head) ||
             (queue_buffer_chain_valid && frame_of[index] == queue_head_cell))) begin
          released_cells = released_cells + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b1;
      for (int unsigned index = 0; index < NUM_CELLS; index++) begin
        in_use[index] <= 1'b0;
        frame_state[index] <= FRAME_NONE;
      end
      open_valid <= '0;
      used_cells <= '0;
      complete_cells <= '0;
    end else if (armed) begin
      // released frames
      if (ingress_buffer_chain_valid_s1 || queue_buffer_chain_valid) begin
        for (int unsigned index = 0; index < NUM_CELLS; index++) begin
          if ((ingress_buffer_chain_valid_s1 && frame_of[index] == ingress_head) ||
              (queue_buffer_chain_valid && frame_of[index] == queue_head_cell)) begin
            in_use[index] <= 1'b0;
          end
        end
      end
      if (ingress_buffer_chain_valid_s1) begin
        frame_state[ingress_head] <= FRAME_NONE;
        open_valid[slot_port] <= 1'b0;
      end
      if (queue_buffer_chain_valid) begin
        frame_state[queue_head_cell] <= FRAME_NONE;
      end

      // written cell
      if (ingress_buffer_write_s1) begin
        in_use[write_cell] <= 1'b1;
        frame_of[write_cell] <= write_frame;
        frame_last[write_frame] <= write_cell;
        frame_state[write_frame] <= ingress_admission_cell_s1.last ? FRAME_COMPLETE
            : FRAME_ASSEMBLING;
        frame_size[write_frame] <= ingress_admission_cell_s1.first ? frame_cells_t'(1)
            : frame_size[write_frame] + 1'b1;
        open_valid[slot_port] <= !ingress_admission_cell_s1.last;
        open_frame[slot_port] <= write_frame;
      end

      used_cells <= used_cells + count_t'(ingress_buffer_write_s1) - released_cells;
      complete_cells <= complete_cells
          + ((ingress_buffer_write_s1 && ingress_admission_cell_s1.last)
             ? (ingress_admission_cell_s1.first ? count_t'(1)
                : count_t'(frame_size[write_frame]) + 1'b1)
             : '0)
          - (queue_buffer_chain_valid ? count_t'(queue_buffer_chain.cells) : '0);
    end
  end

  // PLACES
  // A cell in use is assembling when its frame is open on an ingress port, egressing when an
  // egress port reads its frame, and queued otherwise.
  count_t assembling_cells;
  count_t egressing_cells;
  count_t queued_cells;

  always_comb begin
    assembling_cells = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (open_valid[port]) begin
        assembling_cells = assembling_cells + count_t'(frame_size[open_frame[port]]);
      end
    end
  end

  // A multicast frame read by two ports counts once.
  always_comb begin
    egressing_cells = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      logic counted;
      counted = 1'b0;
      for (int unsigned other = 0; other < port; other++) begin
        counted = counted || (port_reading[other] && port_frame[other] == port_frame[port]);
      end
      if (port_reading[port] && !counted) begin
        egressing_cells = egressing_cells + count_t'(frame_size[port_frame[port]]);
      end
    end
  end

  assign queued_cells = complete_cells - egressing_cells;

  // CHECKS
  logic offer_free;
  logic return_free;
  logic first_opens;
  logic link_owned;
  logic read_owned;
  logic ingress_chain_exact;
  logic queue_chain_exact;
  logic [NUM_PORTS-1:0] open_frame_matches;
  logic [NUM_PORTS-1:0] open_frames_apart;
  logic [NUM_PORTS-1:0] reading_complete;
  logic [NUM_QUEUES-1:0] head_complete;

  always_comb begin
    address_t read_cell;
    address_t read_frame;

    offer_free = (32'(buffer_ingress_cell_s1) < NUM_CELLS) && !in_use[write_cell];
    return_free = !in_use[walker_free_cell];
    first_opens = !open_valid[slot_port];
    link_owned = open_valid[slot_port] && in_use[write_link] &&
        frame_of[write_link] == open_frame[slot_port] &&
        frame_last[open_frame[slot_port]] == write_link;

    read_cell = address_t'(egress_buffer_read_cell);
    read_frame = address_t'(egress_queue_release_frame);
    read_owned = in_use[read_cell] && frame_of[read_cell] == read_frame &&
        frame_state[read_frame] == FRAME_COMPLETE;

    ingress_chain_exact = open_valid[slot_port] && open_frame[slot_port] == ingress_head &&
        ingress_buffer_chain_s1.cells == frame_size[ingress_head] &&
        address_t'(ingress_buffer_chain_s1.tail) == frame_last[ingress_head];
    queue_chain_exact = frame_state[queue_head_cell] == FRAME_COMPLETE &&
        queue_buffer_chain.cells == frame_size[queue_head_cell] &&
        address_t'(queue_buffer_chain.tail) == frame_last[queue_head_cell];

    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      address_t frame;
      frame = open_frame[port];
      if (open_valid[port]) begin
        open_frame_matches[port] = frame_state[frame] == FRAME_ASSEMBLING &&
            ingress_frame_cells[port] == frame_size[frame] &&
            address_t'(ingress_frame_head[port]) == frame &&
            address_t'(ingress_frame_tail[port]) == frame_last[frame];
      end else begin
        open_frame_matches[port] = ingress_frame_cells[port] == '0;
      end
      open_frames_apart[port] = 1'b1;
      for (int unsigned other = 0; other < port; other++) begin
        if (open_valid[port] && open_valid[other] && open_frame[other] == frame) begin
          open_frames_apart[port] = 1'b0;
        end
      end
      reading_complete[port] = !port_reading[port] ||
          frame_state[port_frame[port]] == FRAME_COMPLETE;
    end

    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      address_t frame;
      frame = address_t'(queue_head[queue].frame.frame);
      head_complete[queue] = !queue_head_valid[queue] ||
          (frame_state[frame] == FRAME_COMPLETE &&
           queue_head[queue].frame.cells == frame_size[frame]);
    end
  end

  // Conservation
  assert_free_count :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      32'(buffer_free_cells) + 32'(used_cells) == NUM_CELLS);
  assert_placed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      32'(assembling_cells) + 32'(complete_cells) == 32'(used_cells));
  assert_places_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      egressing_cells <= complete_cells &&
      32'(buffer_free_cells) + 32'(assembling_cells) + 32'(queued_cells) +
      32'(egressing_cells) == NUM_CELLS);

  // Free side
  assert_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      buffer_ingress_ready_s1 |-> offer_free);
  assert_return_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) walker_free_valid |-> return_free);

  // Ingress
  assert_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      ingress_buffer_write_s1 && ingress_admission_cell_s1.first |-> first_opens);
  assert_link_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      ingress_buffer_write_s1 && !ingress_admission_cell_s1.first |-> link_owned);
  assert_open_frames :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      &open_frame_matches && &open_frames_apart);

  // Queues and egress
  assert_heads_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) &head_complete);
  assert_reading_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) &reading_complete);
  assert_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      egress_buffer_read_valid |-> read_owned);

  // Releases
  assert_ingress_chain_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      ingress_buffer_chain_valid_s1 |-> ingress_chain_exact);
  assert_queue_chain_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      queue_buffer_chain_valid |-> queue_chain_exact);
  assert_two_chains :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      ingress_buffer_chain_valid_s1 && queue_buffer_chain_valid
      |-> ingress_head != queue_head_cell);

endmodule

bind mlw_tm mlw_tm_ownership_checker #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CLASSES(NUM_CLASSES),
    .NUM_CELLS  (NUM_CELLS)
) u_tm_ownership_checker (
    .clk                          (clk),
    .rst_n                        (rst_sync_n),
    .buffer_ingress_ready_s1      (buffer_ingress_ready_s1),
    .buffer_ingress_cell_s1       (buffer_ingress_cell_s1),
    .walker_free_valid            (u_cell_buffer.walker_free_valid),
    .walker_free_cell             (u_cell_buffer.walker_free_cell),
    .buffer_free_cells            (buffer_free_cells),
    .ingress_buffer_write_s1      (ingress_buffer_write_s1),
    .ingress_admission_cell_s1    (ingress_admission_cell_s1),
    .ingress_buffer_link_cell_s1  (ingress_buffer_link_cell_s1),
    .ingress_buffer_chain_valid_s1(ingress_buffer_chain_valid_s1),
    .ingress_buffer_chain_s1      (ingress_buffer_chain_s1),
    .ingress_frame_cells          (u_ingress.frame_cells),
    .ingress_frame_head           (u_ingress.frame_head),
    .ingress_frame_tail           (u_ingress.frame_tail),
    .queue_head                   (queue_head),
    .queue_head_valid             (queue_head_valid),
    .queue_buffer_chain_valid     (queue_buffer_chain_valid),
    .queue_buffer_chain           (queue_buffer_chain),
    .egress_buffer_read_valid     (egress_buffer_read_valid),
    .egress_buffer_read_cell      (egress_buffer_read_cell),
    .egress_queue_release_frame   (egress_queue_release_frame)
);
