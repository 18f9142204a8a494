// Formal harness of the cell buffer, playing the ingress, the egress and the queue manager.
module mlw_cell_buffer_formal
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 32,
    localparam int unsigned ADDRESS_W = $clog2(NUM_CELLS),
    localparam int unsigned BANK_DEPTH = NUM_CELLS / NUM_BANKS,
    localparam int unsigned CHAIN_COUNT_W = $clog2(NUM_CELLS + 4)
) (
    input logic clk,

    // INGRESS
    input logic write_request,
    input logic write_extend,  // link the new cell behind the tail of an open chain
    input logic [ADDRESS_W-1:0] write_extend_tail,
    input logic ingress_release,
    input logic [ADDRESS_W-1:0] ingress_release_head,

    // QUEUE MANAGER
    input logic queue_release,
    input logic [ADDRESS_W-1:0] queue_release_head,

    // EGRESS
    input logic read_request,
    input logic [ADDRESS_W-1:0] read_address
);

  // RESET IN THE FIRST CYCLE
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // BUFFER
  logic buffer_ingress_ready_s1;
  cell_id_t buffer_ingress_cell_s1;
  logic ingress_buffer_write_s1;
  logic ingress_buffer_link_s1;
  cell_id_t ingress_buffer_link_cell_s1;
  logic ingress_buffer_chain_valid_s1;
  chain_t ingress_buffer_chain_s1;
  logic queue_buffer_chain_valid;
  chain_t queue_buffer_chain;
  logic buffer_queue_chain_pause;
  logic egress_buffer_read_valid;
  cell_id_t egress_buffer_read_cell;
  cell_data_t buffer_egress_data;
  cell_id_t buffer_egress_link;
  logic buffer_egress_avoid_valid;
  bank_id_t buffer_egress_avoid_bank;
  count_t buffer_free_cells;

  mlw_cell_buffer #(
      .NUM_CELLS(NUM_CELLS)
  ) u_buffer (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .buffer_ingress_ready_s1      (buffer_ingress_ready_s1),
      .buffer_ingress_cell_s1       (buffer_ingress_cell_s1),
      .ingress_buffer_write_s1      (ingress_buffer_write_s1),
      .ingress_buffer_data_s1       ('0),
      .ingress_buffer_link_s1       (ingress_buffer_link_s1),
      .ingress_buffer_link_cell_s1  (ingress_buffer_link_cell_s1),
      .ingress_buffer_chain_valid_s1(ingress_buffer_chain_valid_s1),
      .ingress_buffer_chain_s1      (ingress_buffer_chain_s1),
      .queue_buffer_chain_valid     (queue_buffer_chain_valid),
      .queue_buffer_chain           (queue_buffer_chain),
      .buffer_queue_chain_pause     (buffer_queue_chain_pause),
      .egress_buffer_read_valid     (egress_buffer_read_valid),
      .egress_buffer_read_cell      (egress_buffer_read_cell),
      .buffer_egress_data           (buffer_egress_data),
      .buffer_egress_link           (buffer_egress_link),
      .buffer_egress_avoid_valid    (buffer_egress_avoid_valid),
      .buffer_egress_avoid_bank     (buffer_egress_avoid_bank),
      .buffer_free_cells            (buffer_free_cells)
  );

  // SHADOW OF THE OWNED CELLS
  // Every owned cell records the head of its chain, so a release finds its members without
  // walking the links.
  logic [NUM_CELLS-1:0] owned;
  logic [NUM_CELLS-1:0] chain_tail;  // last cell of its chain so far
  logic [NUM_CELLS-1:0][ADDRESS_W-1:0] chain_head_of;
  logic [NUM_CELLS-1:0][ADDRESS_W-1:0] chain_last;  // kept at the head
  frame_cells_t [NUM_CELLS-1:0] chain_size;  // kept at the head
  count_t owned_count;
  logic [NUM_CELLS-1:0] returning;  // released and not yet back in a free list
  logic [ADDRESS_W-1:0] new_cell;
  logic [ADDRESS_W-1:0] read_cell;

  assign new_cell  = buffer_ingress_cell_s1[ADDRESS_W-1:0];
  assign read_cell = read_address;

  function automatic logic [NUM_CELLS-1:0] members(logic [ADDRESS_W-1:0] head);
    logic [NUM_CELLS-1:0] found;
    for (int unsigned index = 0; index < NUM_CELLS; index++) begin
      found[index] = owned[index] && (chain_head_of[index] == head);
    end
    return found;
  endfunction

  logic [NUM_CELLS-1:0] ingress_members;
  logic [NUM_CELLS-1:0] queue_members;
  logic [ADDRESS_W-1:0] extend_head;
  frame_cells_t ingress_size;
  frame_cells_t queue_size;

  assign ingress_members = members(ingress_release_head);
  assign queue_members = members(queue_release_head);
  assign extend_head = chain_head_of[write_extend_tail];
  assign ingress_size = ingress_release ? chain_size[ingress_release_head] : '0;
  assign queue_size = queue_release ? chain_size[queue_release_head] : '0;

  // DRIVES
  assign ingress_buffer_write_s1 = rst_n && write_request;
  assign ingress_buffer_link_s1 = write_extend;
  assign ingress_buffer_link_cell_s1 = cell_id_t'(write_extend_tail);
  assign ingress_buffer_chain_valid_s1 = rst_n && ingress_release;
  assign ingress_buffer_chain_s1 = '{
          head: cell_id_t'(ingress_release_head),
          tail: cell_id_t'(chain_last[ingress_release_head]),
          cells: chain_size[ingress_release_head]
      };
  assign queue_buffer_chain_valid = rst_n && queue_release;
  assign queue_buffer_chain = '{
          head: cell_id_t'(queue_release_head),
          tail: cell_id_t'(chain_last[queue_release_head]),
          cells: chain_size[queue_release_head]
      };
  assign egress_buffer_read_valid = rst_n && read_request;
  assign egress_buffer_read_cell = cell_id_t'(read_cell);

  // ENVIRONMENT RULES
  always_comb begin
    if (rst_n) begin
      if (write_request) begin
        m_write_when_ready : assume (buffer_ingress_ready_s1);
        m_no_release_with_write : assume (!ingress_release);
      end
      if (write_request && write_extend) begin
        m_extend_owned_tail : assume (owned[write_extend_tail] && chain_tail[write_extend_tail]);
        m_extend_frame_size : assume (32'(chain_size[extend_head]) < MAX_FRAME_CELLS);
        m_extend_not_released : assume (!(queue_release && extend_head == queue_release_head));
      end
      if (ingress_release) begin
        m_ingress_owned_head :
        assume (owned[ingress_release_head] &&
            chain_head_of[ingress_release_head] == ingress_release_head);
        m_ingress_frame_size : assume (32'(chain_size[ingress_release_head]) < MAX_FRAME_CELLS);
      end
      if (queue_release) begin
        m_queue_owned_head :
        assume (owned[queue_release_head] &&
            chain_head_of[queue_release_head] == queue_release_head);
      end
      if (ingress_release && queue_release) begin
        m_two_chains : assume (ingress_release_head != queue_release_head);
      end
      if (read_request) begin
        m_read_owned : assume (owned[read_cell]);
        m_read_not_linked :
        assume (!(write_request && write_extend && write_extend_tail == read_cell));
      end
      if (read_request && buffer_egress_avoid_valid) begin
        m_read_avoids_bank : assume (cell_bank(cell_id_t'(read_cell)) != buffer_egress_avoid_bank);
      end
    end
  end

  // SHADOW UPDATE
  logic [NUM_CELLS-1:0] released;
  logic [NUM_CELLS-1:0] returned;

  assign released = (ingress_release ? ingress_members : '0) | (queue_release ? queue_members : '0);

  always_comb begin
    returned = '0;
    if (u_buffer.walker_free_valid) begin
      returned[u_buffer.walker_free_cell] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
      owned_count <= '0;
      returning <= '0;
    end else begin
      owned <= (owned & ~released) | (ingress_buffer_write_s1 ? (NUM_CELLS'(1) << new_cell) : '0);
      owned_count <= owned_count + count_t'(ingress_buffer_write_s1) - count_t'(ingress_size) -
          count_t'(queue_size);
      returning <= (returning & ~returned) | released;
      if (ingress_buffer_write_s1) begin
        chain_tail[new_cell] <= 1'b1;
        if (write_extend) begin
          chain_head_of[new_cell] <= extend_head;
          chain_tail[write_extend_tail] <= 1'b0;
          chain_last[extend_head] <= new_cell;
          chain_size[extend_head] <= chain_size[extend_head] + 1'b1;
        end else begin
          chain_head_of[new_cell] <= new_cell;
          chain_last[new_cell] <= new_cell;
          chain_size[new_cell] <= frame_cells_t'(1);
        end
      end
    end
  end

  // OWNERSHIP
  always_comb begin
    if (rst_n) begin
      if (buffer_ingress_ready_s1) begin
        a_offer_in_range : assert (32'(buffer_ingress_cell_s1) < NUM_CELLS);
        a_offer_not_owned : assert (!owned[new_cell]);
      end
      if (u_buffer.walker_free_valid) begin
        a_return_not_owned : assert (!owned[u_buffer.walker_free_cell]);
        a_return_released : assert (returning[u_buffer.walker_free_cell]);
      end
      if (u_buffer.walker_link_read && ingress_buffer_write_s1 && write_extend) begin
        a_link_b_no_collision : assert (u_buffer.walker_link_address != write_extend_tail);
      end
    end
  end

  // BANK CONFLICT
  always_comb begin
    if (rst_n && ingress_buffer_write_s1 && egress_buffer_read_valid) begin
      a_write_not_read_bank :
      assert (cell_bank(buffer_ingress_cell_s1) != cell_bank(egress_buffer_read_cell));
    end
  end

  // CONSERVATION
  always_comb begin
    if (rst_n) begin
      a_conservation : assert (count_t'(buffer_free_cells + owned_count) == count_t'(NUM_CELLS));
    end
  end

  // FIFO BOUNDS
  always_comb begin
    if (rst_n) begin
      a_chain_fifo_ram : assert (32'(u_buffer.u_chain_fifo.ram_count) <= NUM_CELLS);
      a_chain_fifo_count : assert (32'(u_buffer.chain_count) <= NUM_CELLS);
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    always_comb begin
      if (rst_n) begin
        a_free_fifo_ram :
        assert (32'(u_buffer.g_bank[bank].u_free_list.u_fifo.ram_count) <= BANK_DEPTH);
        a_free_fifo_count :
        assert (32'(u_buffer.g_bank[bank].u_free_list.fifo_count) <= BANK_DEPTH);
        a_bank_free : assert (32'(u_buffer.bank_free[bank]) <= BANK_DEPTH);
      end
    end
  end

  // RECLAIM PROGRESS
  // The walker returns a cell in every cycle after one in which the chain FIFO shows a chain or a
  // walk is not at its last cell. A released cell therefore waits only behind the other free
  // cells in the chain FIFO and the walker, and is back in a free list within NUM_CELLS + 1 cycles
  // of its release.
  logic head_valid_previous;
  logic walk_continues_previous;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_previous <= 1'b0;
      walk_continues_previous <= 1'b0;
    end else begin
      head_valid_previous <= u_buffer.chain_head_valid;
      walk_continues_previous <= u_buffer.walker_link_read;
    end
  end

  // The chain FIFO fills its flop buffer before its RAM, which keeps the head valid while any
  // chain waits.
  always_comb begin
    if (rst_n) begin
      a_chain_buffer_total :
      assert (u_buffer.u_chain_fifo.count == CHAIN_COUNT_W'(u_buffer.u_chain_fifo.held) +
          CHAIN_COUNT_W'(u_buffer.u_chain_fifo.out_valid) +
          CHAIN_COUNT_W'(u_buffer.u_chain_fifo.ram_count));
      a_chain_buffer_held : assert (u_buffer.u_chain_fifo.held <= 2'd2);
      if (u_buffer.u_chain_fifo.held == 2'd0) begin
        a_chain_buffer_empty :
        assert (!u_buffer.u_chain_fifo.out_valid && u_buffer.u_chain_fifo.ram_count == '0);
      end
      if (u_buffer.u_chain_fifo.held == 2'd1 && !u_buffer.u_chain_fifo.out_valid) begin
        a_chain_buffer_refill : assert (u_buffer.u_chain_fifo.ram_count == '0);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (u_buffer.chain_count != '0) begin
        a_chain_visible : assert (u_buffer.chain_head_valid);
      end
      if (head_valid_previous || walk_continues_previous) begin
        a_walker_busy : assert (u_buffer.walker_free_valid);
      end
    end
  end

  // DEPTH REACHED
  logic [NUM_BANKS-1:0] reused;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_reuse
    assign reused[bank] = u_buffer.g_bank[bank].u_free_list.fifo_pop;
  end

  always_comb begin
    if (rst_n) begin
      c_cell_reused : cover (ingress_buffer_write_s1 && reused != '0);
      c_chain_in_ram : cover (u_buffer.u_chain_fifo.ram_count != '0);
    end
  end

endmodule
