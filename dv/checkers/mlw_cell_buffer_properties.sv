// Ownership, conservation, FIFO bounds and reclaim progress of the cell buffer.
module mlw_cell_buffer_properties
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 4096,
    localparam int unsigned BANK_DEPTH = NUM_CELLS / NUM_BANKS,
    localparam int unsigned ADDRESS_W = $clog2(NUM_CELLS),
    localparam int unsigned FREE_W = $clog2(BANK_DEPTH + 1),
    localparam int unsigned CHAIN_COUNT_W = $clog2(NUM_CELLS + 4),
    localparam int unsigned RETURN_BOUND = NUM_CELLS + 1  // release to the last cell back, in cycles
) (
    input logic clk,
    input logic rst_n,

    input logic buffer_ingress_ready_s1,
    input cell_id_t buffer_ingress_cell_s1,
    input logic ingress_buffer_write_s1,
    input logic ingress_buffer_link_s1,
    // verilator lint_off UNUSEDSIGNAL
    // Ids arrive at full width, and a smaller build uses only their low bits.
    input cell_id_t ingress_buffer_link_cell_s1,
    // verilator lint_on UNUSEDSIGNAL
    input logic ingress_buffer_chain_valid_s1,
    input chain_t ingress_buffer_chain_s1,
    input logic queue_buffer_chain_valid,
    input chain_t queue_buffer_chain,
    input logic egress_buffer_read_valid,
    input cell_id_t egress_buffer_read_cell,
    input count_t buffer_free_cells,

    input logic [NUM_BANKS-1:0][FREE_W-1:0] bank_free,
    input logic chain_head_valid,
    input logic [CHAIN_COUNT_W-1:0] chain_count,
    input logic walker_link_read,
    input logic [ADDRESS_W-1:0] walker_link_address,
    input logic walker_free_valid,
    input logic [ADDRESS_W-1:0] walker_free_cell
);

  // SHADOW
  // A cell is owned from its write to the release of its chain, and returning from that release
  // until the walker gives it back. The shadow is a model updated in order within one edge, so it
  // uses blocking assignments.
  /* verilator lint_off BLKSEQ */
  logic [NUM_CELLS-1:0] owned;
  logic [NUM_CELLS-1:0] returning;
  logic [ADDRESS_W-1:0] shadow_link[NUM_CELLS];
  longint unsigned cycle;
  longint unsigned release_cycle[$];  // per chain in the chain FIFO, in order
  int unsigned release_cells[$];
  int unsigned walked;  // cells of the oldest chain already given back
  logic chain_done;
  longint unsigned chain_age;

  logic [ADDRESS_W-1:0] offered;
  logic [ADDRESS_W-1:0] link_cell;

  assign offered   = buffer_ingress_cell_s1[ADDRESS_W-1:0];
  assign link_cell = ingress_buffer_link_cell_s1[ADDRESS_W-1:0];

  // verilator lint_off UNUSEDSIGNAL
  function automatic void release_chain(chain_t chain);
    logic [ADDRESS_W-1:0] current;
    current = chain.head[ADDRESS_W-1:0];
    for (int unsigned step = 0; step < int'(chain.cells); step++) begin
      owned[current] = 1'b0;
      returning[current] = 1'b1;
      current = shadow_link[current];
    end
    release_cycle.push_back(cycle);
    release_cells.push_back(int'(chain.cells));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned = '0;
      returning = '0;
      cycle = 0;
      walked = 0;
      release_cycle.delete();
      release_cells.delete();
    end else begin
      if (walker_free_valid) begin
        returning[walker_free_cell] = 1'b0;
        walked++;
        if (release_cells.size() != 0 && walked == release_cells[0]) begin
          void'(release_cycle.pop_front());
          void'(release_cells.pop_front());
          walked = 0;
        end
      end
      if (queue_buffer_chain_valid) begin
        release_chain(queue_buffer_chain);
      end
      if (ingress_buffer_chain_valid_s1) begin
        release_chain(ingress_buffer_chain_s1);
      end
      if (ingress_buffer_write_s1) begin
        owned[offered] = 1'b1;
        if (ingress_buffer_link_s1) begin
          shadow_link[link_cell] = offered;
        end
      end
      cycle++;
    end
  end
  /* verilator lint_on BLKSEQ */

  always_comb begin
    chain_done = walker_free_valid && release_cells.size() != 0 && walked + 1 == release_cells[0];
    chain_age  = (release_cycle.size() != 0) ? cycle - release_cycle[0] : 0;
  end

  // OWNERSHIP
  a_offer_not_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_ingress_ready_s1 |-> !owned[offered] && !returning[offered]);

  a_return_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_free_valid |-> returning[walker_free_cell] && !owned[walker_free_cell]);

  a_link_b_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_buffer_write_s1 && ingress_buffer_link_s1 && walker_link_read |->
      walker_link_address != link_cell);

  a_write_not_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_buffer_write_s1 && egress_buffer_read_valid |->
      cell_bank(
      buffer_ingress_cell_s1
  ) != cell_bank(
      egress_buffer_read_cell
  ));

  // CONSERVATION
  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(buffer_free_cells) + $countones(
      owned
  ) == NUM_CELLS);

  // FIFO BOUNDS
  a_chain_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(chain_count) <= NUM_CELLS);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_bank_free_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(bank_free[bank]) <= BANK_DEPTH);
  end

  // RECLAIM PROGRESS
  // A reset pulse between two edges leaves rst_n high at both, so live_previous guards the second
  // cycle of the walker check.
  logic live_previous;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_previous <= 1'b0;
    end else begin
      live_previous <= 1'b1;
    end
  end

  a_chain_visible :
  assert property (@(posedge clk) disable iff (!rst_n) chain_count != '0 |-> chain_head_valid);

  a_walker_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_head_valid || walker_link_read |=> !live_previous || walker_free_valid);

  a_return_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_done |-> chain_age <= 64'(RETURN_BOUND));

endmodule

bind mlw_cell_buffer mlw_cell_buffer_properties #(
    .NUM_CELLS(NUM_CELLS)
) u_properties (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .buffer_ingress_ready_s1      (buffer_ingress_ready_s1),
    .buffer_ingress_cell_s1       (buffer_ingress_cell_s1),
    .ingress_buffer_write_s1      (ingress_buffer_write_s1),
    .ingress_buffer_link_s1       (ingress_buffer_link_s1),
    .ingress_buffer_link_cell_s1  (ingress_buffer_link_cell_s1),
    .ingress_buffer_chain_valid_s1(ingress_buffer_chain_valid_s1),
    .ingress_buffer_chain_s1      (ingress_buffer_chain_s1),
    .queue_buffer_chain_valid     (queue_buffer_chain_valid),
    .queue_buffer_chain           (queue_buffer_chain),
    .egress_buffer_read_valid     (egress_buffer_read_valid),
    .egress_buffer_read_cell      (egress_buffer_read_cell),
    .buffer_free_cells            (buffer_free_cells),
    .bank_free                    (bank_free),
    .chain_head_valid             (chain_head_valid),
    .chain_count                  (chain_count),
    .walker_link_read             (walker_link_read),
    .walker_link_address          (walker_link_address),
    .walker_free_valid            (walker_free_valid),
    .walker_free_cell             (walker_free_cell)
);
