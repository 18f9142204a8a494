// Bound checker of the cell buffer: ownership, bank use, allocation rule and free cell count.
module mlw_cell_buffer_checker
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 4096,
    localparam int unsigned BANK_DEPTH = NUM_CELLS / NUM_BANKS,
    localparam int unsigned ADDRESS_W = $clog2(NUM_CELLS),
    localparam int unsigned FREE_W = $clog2(BANK_DEPTH + 1),
    localparam int unsigned CHAIN_COUNT_W = $clog2(NUM_CELLS + 4),
    localparam int unsigned CHAIN_PAUSE_LEVEL = NUM_CELLS - ((NUM_CELLS >= 64) ? 16 : NUM_CELLS / 2)
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic buffer_ingress_ready_s1,
    input cell_id_t buffer_ingress_cell_s1,
    input logic ingress_buffer_write_s1,
    input logic ingress_buffer_link_s1,
    input cell_id_t ingress_buffer_link_cell_s1,
    input logic ingress_buffer_chain_valid_s1,
    input chain_t ingress_buffer_chain_s1,
    input logic queue_buffer_chain_valid,
    input chain_t queue_buffer_chain,
    input logic buffer_queue_chain_pause,
    input logic egress_buffer_read_valid,
    input cell_id_t egress_buffer_read_cell,
    input logic buffer_egress_avoid_valid,
    input bank_id_t buffer_egress_avoid_bank,
    input count_t buffer_free_cells,

    // INTERNALS
    input logic [NUM_BANKS-1:0] bank_ready,
    input logic [NUM_BANKS-1:0][FREE_W-1:0] bank_free,
    input logic [NUM_BANKS-1:0] bank_take,
    input logic [NUM_BANKS-1:0] bank_give,
    input bank_id_t write_bank,
    input logic chain_head_valid,
    input logic chain_pop,
    input logic [CHAIN_COUNT_W-1:0] chain_count,
    input logic walker_link_read,
    input logic [ADDRESS_W-1:0] walker_link_address,
    input logic walker_free_valid,
    input logic [ADDRESS_W-1:0] walker_free_cell
);

  int unsigned failures = 0;

  function automatic void fail(string message);
    failures++;
    $error("%s", message);
  endfunction

  logic link_write;
  bank_id_t read_bank;
  logic [NUM_BANKS-1:0] read_busy;
  logic [NUM_BANKS-1:0] candidate;
  logic read_bank_ready;
  logic avoid_due;

  assign link_write = ingress_buffer_write_s1 && ingress_buffer_link_s1;
  assign read_bank  = cell_bank(egress_buffer_read_cell);

  always_comb begin
    read_busy = '0;
    read_busy[read_bank] = egress_buffer_read_valid;
    candidate = bank_ready & ~read_busy;
    read_bank_ready = bank_ready[read_bank];
    avoid_due = !buffer_ingress_ready_s1 && egress_buffer_read_valid && read_bank_ready;
  end

  // WRITE SLOT AND BANKS
  a_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_buffer_write_s1 |-> buffer_ingress_ready_s1)
  else fail("write without ready");

  a_write_not_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_buffer_write_s1 && egress_buffer_read_valid |->
      cell_bank(
      buffer_ingress_cell_s1
  ) != read_bank)
  else fail("read and write in one bank");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_take))
  else fail("more than one bank written");

  a_cell_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_ingress_ready_s1 |-> 32'(buffer_ingress_cell_s1) < NUM_CELLS)
  else fail("offered cell out of range");

  a_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_buffer_read_valid |-> 32'(egress_buffer_read_cell) < NUM_CELLS)
  else fail("read cell out of range");

  a_chain_not_with_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ingress_buffer_chain_valid_s1 && ingress_buffer_write_s1))
  else fail("write slot wrote a cell and released a chain in one cycle");

  a_slot_chain_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_buffer_chain_valid_s1 |->
      ingress_buffer_chain_s1.cells != '0 && 32'(ingress_buffer_chain_s1.cells) <= MAX_FRAME_CELLS)
  else fail("write slot chain size out of range");

  a_queue_chain_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_buffer_chain_valid |->
      queue_buffer_chain.cells != '0 && 32'(queue_buffer_chain.cells) <= MAX_FRAME_CELLS)
  else fail("queue manager chain size out of range");

  // ALLOCATION RULE
  // Most free cells among the banks with a cell ready outside the read bank, ties round robin.
  bank_id_t tie_pointer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tie_pointer <= '0;
    end else if (ingress_buffer_write_s1) begin
      tie_pointer <= write_bank + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      logic [FREE_W-1:0] most;
      bank_id_t expected_bank;
      logic found;

      most = '0;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (candidate[bank] && bank_free[bank] > most) begin
          most = bank_free[bank];
        end
      end
      found = 1'b0;
      expected_bank = '0;
      for (int unsigned offset = 0; offset < NUM_BANKS; offset++) begin
        bank_id_t bank;
        bank = tie_pointer + bank_id_t'(offset);
        if (!found && candidate[bank] && bank_free[bank] == most) begin
          found = 1'b1;
          expected_bank = bank;
        end
      end
      if (buffer_ingress_ready_s1 != (candidate != '0)) begin
        fail($sformatf("ready %b with candidates %b", buffer_ingress_ready_s1, candidate));
      end
      if (found && cell_bank(buffer_ingress_cell_s1) != expected_bank) begin
        fail($sformatf(
             "offered bank %0d, expected %0d", cell_bank(buffer_ingress_cell_s1), expected_bank));
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_free_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(bank_free[bank]) <= BANK_DEPTH)
    else fail("bank free count above the bank size");

    a_ready_has_free :
    assert property (@(posedge clk) disable iff (!rst_n) bank_ready[bank] |-> bank_free[bank] != '0)
    else fail("bank ready with no free cell");
  end

  // READ BANK AVOIDANCE
  a_avoid :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_egress_avoid_valid == $past(
      avoid_due
  ))
  else fail("avoid request does not match the previous cycle");

  a_avoid_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_egress_avoid_valid |-> buffer_egress_avoid_bank == $past(
      read_bank
  ))
  else fail("avoid bank is not the previous read bank");

  // LINK RAMS
  // Neither copy is read at the address written in the same cycle, so neither needs a forward.
  logic [NUM_CELLS-1:0] link_written;  // since power-up, like the RAM contents
  logic [NUM_CELLS-1:0][ADDRESS_W-1:0] link_shadow;

  initial begin
    link_written = '0;
  end

  always @(posedge clk) begin
    if (rst_n && link_write) begin
      link_written[ingress_buffer_link_cell_s1[ADDRESS_W-1:0]] <= 1'b1;
      link_shadow[ingress_buffer_link_cell_s1[ADDRESS_W-1:0]] <=
          buffer_ingress_cell_s1[ADDRESS_W-1:0];
    end
  end

  a_link_a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(link_write && egress_buffer_read_valid &&
        ingress_buffer_link_cell_s1 == egress_buffer_read_cell))
  else fail("link copy A read and written at one address");

  a_link_b_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(link_write && walker_link_read &&
        ingress_buffer_link_cell_s1[ADDRESS_W-1:0] == walker_link_address))
  else fail("link copy B read and written at one address");

  a_link_b_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_link_read |-> link_written[walker_link_address])
  else fail("walker read a link word never written");

  // OWNERSHIP, CHAINS AND WALK
  // A cell is owned from its write until the walker returns it. The chains are modelled in
  // arrival order, and each walk must follow the links written for it and end at its tail.
  logic [NUM_CELLS-1:0] owned;
  chain_t chains[$];
  int unsigned chain_cells;  // cells in the chain FIFO
  int unsigned walk_left;  // cells of the current walk not yet returned
  logic [ADDRESS_W-1:0] walk_next;
  logic [ADDRESS_W-1:0] walk_tail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= '0;
      chains.delete();
      chain_cells <= 0;
      walk_left   <= 0;
    end else begin
      int unsigned left;
      int unsigned held;
      logic [ADDRESS_W-1:0] next_cell;

      left = walk_left;
      held = chain_cells;
      next_cell = walk_next;

      // The walker returns a cell
      if (walker_free_valid) begin
        if (left == 0) begin
          fail("walker returned a cell outside any chain");
        end else begin
          if (walker_free_cell != next_cell) begin
            fail($sformatf("walker returned cell %0d, expected %0d", walker_free_cell, next_cell));
          end
          if (!owned[walker_free_cell]) begin
            fail($sformatf("cell %0d returned while not owned", walker_free_cell));
          end
          owned[walker_free_cell] <= 1'b0;
          left--;
          if (left == 0 && walker_free_cell != walk_tail) begin
            fail($sformatf("walk ended at cell %0d, tail is %0d", walker_free_cell, walk_tail));
          end
          next_cell = link_shadow[walker_free_cell];
        end
      end

      // The walker takes the next chain
      if (chain_pop) begin
        if (chains.size() == 0) begin
          fail("chain taken with no chain waiting");
        end else begin
          if (left != 0) begin
            fail("chain taken before the last walk ended");
          end
          left = 32'(chains[0].cells);
          held -= 32'(chains[0].cells);
          next_cell = chains[0].head[ADDRESS_W-1:0];
          walk_tail <= chains[0].tail[ADDRESS_W-1:0];
          void'(chains.pop_front());
        end
      end

      // Chains arrive, queue manager first
      if (queue_buffer_chain_valid) begin
        if (!owned[queue_buffer_chain.head[ADDRESS_W-1:0]] ||
            !owned[queue_buffer_chain.tail[ADDRESS_W-1:0]]) begin
          fail($sformatf(
               "queue manager released chain %0d to %0d of cells not owned",
               queue_buffer_chain.head,
               queue_buffer_chain.tail
               ));
        end
        chains.push_back(queue_buffer_chain);
        held += 32'(queue_buffer_chain.cells);
      end
      if (ingress_buffer_chain_valid_s1) begin
        if (!owned[ingress_buffer_chain_s1.head[ADDRESS_W-1:0]] ||
            !owned[ingress_buffer_chain_s1.tail[ADDRESS_W-1:0]]) begin
          fail("write slot released a chain of cells not owned");
        end
        chains.push_back(ingress_buffer_chain_s1);
        held += 32'(ingress_buffer_chain_s1.cells);
      end

      // A cell is handed out
      if (ingress_buffer_write_s1) begin
        if (owned[buffer_ingress_cell_s1[ADDRESS_W-1:0]]) begin
          fail($sformatf("cell %0d handed out twice", buffer_ingress_cell_s1));
        end
        owned[buffer_ingress_cell_s1[ADDRESS_W-1:0]] <= 1'b1;
      end

      walk_left   <= left;
      chain_cells <= held;
      walk_next   <= next_cell;
    end
  end

  // FREE CELL COUNT
  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned listed;
      listed = 0;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        listed += 32'(bank_free[bank]);
      end
      if (32'(buffer_free_cells) != listed + chain_cells + walk_left) begin
        fail($sformatf(
             "free cells %0d, lists %0d + chain FIFO %0d + walker %0d",
             buffer_free_cells,
             listed,
             chain_cells,
             walk_left
             ));
      end
      if (32'(buffer_free_cells) + 32'($countones(
              owned
          )) != NUM_CELLS + chain_cells + walk_left) begin
        fail(
            $sformatf(
            "free cells %0d and owned cells %0d do not add up", buffer_free_cells, $countones(owned)
            ));
      end
    end
  end

  // CHAIN FIFO
  // Chains hold disjoint cells, so the FIFO never holds more chains than the buffer has cells.
  a_chain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(chain_count) <= NUM_CELLS)
  else fail("chain FIFO holds more chains than cells");

  a_chain_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) chain_pop |-> chain_head_valid)
  else fail("walker took a chain from an empty FIFO");

  a_pause :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_queue_chain_pause == (32'(chain_count) >= CHAIN_PAUSE_LEVEL))
  else fail("pause does not follow the chain FIFO level");

  a_walker_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_give))
  else fail("walker returned cells to two banks");

endmodule

bind mlw_cell_buffer mlw_cell_buffer_checker #(
    .NUM_CELLS(NUM_CELLS)
) u_checker (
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
    .buffer_queue_chain_pause     (buffer_queue_chain_pause),
    .egress_buffer_read_valid     (egress_buffer_read_valid),
    .egress_buffer_read_cell      (egress_buffer_read_cell),
    .buffer_egress_avoid_valid    (buffer_egress_avoid_valid),
    .buffer_egress_avoid_bank     (buffer_egress_avoid_bank),
    .buffer_free_cells            (buffer_free_cells),
    .bank_ready                   (bank_ready),
    .bank_free                    (bank_free),
    .bank_take                    (bank_take),
    .bank_give                    (bank_give),
    .write_bank                   (write_bank),
    .chain_head_valid             (chain_head_valid),
    .chain_pop                    (chain_pop),
    .chain_count                  (chain_count),
    .walker_link_read             (walker_link_read),
    .walker_link_address          (walker_link_address),
    .walker_free_valid            (walker_free_valid),
    .walker_free_cell             (walker_free_cell)
);
