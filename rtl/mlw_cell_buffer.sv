// Banked cell buffer with link memory, per-bank free lists and the reclaim walker.
module mlw_cell_buffer
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 4096
) (
    input logic clk,
    input logic rst_n,

    // CELL WRITE
    output logic buffer_ingress_ready_s1,
    output cell_id_t buffer_ingress_cell_s1,
    input logic ingress_buffer_write_s1,
    input cell_data_t ingress_buffer_data_s1,
    input logic ingress_buffer_link_s1,
    input cell_id_t ingress_buffer_link_cell_s1,

    // RELEASED CHAINS
    input  logic   ingress_buffer_chain_valid_s1,
    input  chain_t ingress_buffer_chain_s1,
    input  logic   queue_buffer_chain_valid,
    input  chain_t queue_buffer_chain,
    output logic   buffer_queue_chain_pause,

    // CELL READ
    input logic egress_buffer_read_valid,
    input cell_id_t egress_buffer_read_cell,
    output cell_data_t buffer_egress_data,
    output cell_id_t buffer_egress_link,
    output logic buffer_egress_avoid_valid,
    output bank_id_t buffer_egress_avoid_bank,

    // STATUS
    output count_t buffer_free_cells
);

  localparam int unsigned BANK_DEPTH = NUM_CELLS / NUM_BANKS;
  localparam int unsigned INDEX_W = $clog2(BANK_DEPTH);
  localparam int unsigned ADDRESS_W = $clog2(NUM_CELLS);  // cell id bits in use
  localparam int unsigned FREE_W = $clog2(BANK_DEPTH + 1);
  localparam int unsigned CHAIN_DEPTH = NUM_CELLS;
  localparam int unsigned CHAIN_COUNT_W = $clog2(CHAIN_DEPTH + 4);
  localparam int unsigned CHAIN_PAUSE_MARGIN = (CHAIN_DEPTH >= 64) ? 16 : CHAIN_DEPTH / 2;
  localparam int unsigned CHAIN_PAUSE_LEVEL = CHAIN_DEPTH - CHAIN_PAUSE_MARGIN;

  // Chain FIFO entry, without the tail that a walk does not need
  typedef struct packed {
    logic [ADDRESS_W-1:0] head;
    frame_cells_t cells;
  } chain_entry_t;

  // ALLOCATION
  logic [NUM_BANKS-1:0] bank_ready;
  logic [NUM_BANKS-1:0][INDEX_W-1:0] bank_index;
  logic [NUM_BANKS-1:0][FREE_W-1:0] bank_free;
  logic [NUM_BANKS-1:0] bank_take;
  logic [NUM_BANKS-1:0] bank_give;
  bank_id_t write_bank;
  logic [INDEX_W-1:0] write_index;
  logic [ADDRESS_W-1:0] write_cell;

  // READ
  bank_id_t read_bank;
  logic [INDEX_W-1:0] read_index;
  bank_id_t read_bank_held;  // bank of the last read, steers the data output
  logic read_returning;  // the macros show read data this cycle
  logic [NUM_BANKS-1:0][CELL_BITS-1:0] bank_read_data;
  logic [ADDRESS_W-1:0] link_a_read_data;

  // RELEASE
  logic [1:0] chain_push;
  chain_entry_t [1:0] chain_push_entry;
  logic chain_head_valid;
  chain_entry_t chain_head;
  logic chain_pop;
  logic [CHAIN_COUNT_W-1:0] chain_count;
  logic walker_link_read;
  logic [ADDRESS_W-1:0] walker_link_address;
  logic [ADDRESS_W-1:0] link_b_read_data;
  logic walker_free_valid;
  logic [ADDRESS_W-1:0] walker_free_cell;

  logic unused_input_bits;

  // Chain tails are not needed to walk a chain, and a small build uses only the low id bits
  assign unused_input_bits = ^{
          ingress_buffer_chain_s1.tail,
          queue_buffer_chain.tail,
          ingress_buffer_chain_s1.head,
          queue_buffer_chain.head,
          ingress_buffer_link_cell_s1,
          egress_buffer_read_cell
      };

  // FREE LISTS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bank_take[bank] = ingress_buffer_write_s1 && (write_bank == bank_id_t'(bank));
    assign bank_give[bank] = walker_free_valid &&
        (walker_free_cell[BANK_W-1:0] == bank_id_t'(bank));

    mlw_free_list #(
        .DEPTH(BANK_DEPTH)
    ) u_free_list (
        .clk       (clk),
        .rst_n     (rst_n),
        .ready     (bank_ready[bank]),
        .index     (bank_index[bank]),
        .take      (bank_take[bank]),
        .give      (bank_give[bank]),
        .give_index(walker_free_cell[ADDRESS_W-1:BANK_W]),
        .free_count(bank_free[bank])
    );
  end

  // ALLOCATOR
  assign read_bank  = cell_bank(egress_buffer_read_cell);
  assign read_index = egress_buffer_read_cell[BANK_W+:INDEX_W];

  mlw_bank_allocator #(
      .FREE_W(FREE_W)
  ) u_allocator (
      .clk        (clk),
      .rst_n      (rst_n),
      .bank_ready (bank_ready),
      .bank_free  (bank_free),
      .read_valid (egress_buffer_read_valid),
      .read_bank  (read_bank),
      .write      (ingress_buffer_write_s1),
      .ready      (buffer_ingress_ready_s1),
      .bank       (write_bank),
      .avoid_valid(buffer_egress_avoid_valid),
      .avoid_bank (buffer_egress_avoid_bank)
  );

  assign write_index = bank_index[write_bank];
  assign write_cell = {write_index, write_bank};
  assign buffer_ingress_cell_s1 = cell_id_t'(write_cell);

  // CELL DATA BANKS
  // The address follows the read, which comes from flops, so the late write enable only gates
  // the macro. The allocator never puts the write in the read bank.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_data
    logic read_here;

    assign read_here = egress_buffer_read_valid && (read_bank == bank_id_t'(bank));

    mlw_sram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CELL_BITS)
    ) u_sram (
        .clk       (clk),
        .enable    (read_here || bank_take[bank]),
        .write     (!read_here),
        .address   (read_here ? read_index : write_index),
        .write_data(ingress_buffer_data_s1),
        .read_data (bank_read_data[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_held <= '0;
      read_returning <= 1'b0;
    end else begin
      read_returning <= egress_buffer_read_valid;
      if (egress_buffer_read_valid) begin
        read_bank_held <= read_bank;
      end
    end
  end

  // READ DATA REGISTER
  // The bank mux output is registered beside the macros. The macro access takes about half the
  // cycle at the slow corner, which leaves too little to carry 512 bits to every egress port.
  always_ff @(posedge clk) begin
    if (read_returning) begin
      buffer_egress_data <= bank_read_data[read_bank_held];
    end
  end

  // LINK COPIES
  // Both copies take the same write. Copy A follows the reader and copy B the walker.
  mlw_sram_2p #(
      .DEPTH(NUM_CELLS),
      .WIDTH(ADDRESS_W)
  ) u_link_a (
      .clk          (clk),
      .read_enable  (egress_buffer_read_valid),
      .read_address (egress_buffer_read_cell[ADDRESS_W-1:0]),
      .read_data    (link_a_read_data),
      .write_enable (ingress_buffer_write_s1 && ingress_buffer_link_s1),
      .write_address(ingress_buffer_link_cell_s1[ADDRESS_W-1:0]),
      .write_data   (write_cell)
  );

  mlw_sram_2p #(
      .DEPTH(NUM_CELLS),
      .WIDTH(ADDRESS_W)
  ) u_link_b (
      .clk          (clk),
      .read_enable  (walker_link_read),
      .read_address (walker_link_address),
      .read_data    (link_b_read_data),
      .write_enable (ingress_buffer_write_s1 && ingress_buffer_link_s1),
      .write_address(ingress_buffer_link_cell_s1[ADDRESS_W-1:0]),
      .write_data   (write_cell)
  );

  assign buffer_egress_link = cell_id_t'(link_a_read_data);

  // CHAIN FIFO
  assign chain_push = {ingress_buffer_chain_valid_s1, queue_buffer_chain_valid};
  assign chain_push_entry[0] = '{
          head: queue_buffer_chain.head[ADDRESS_W-1:0],
          cells: queue_buffer_chain.cells
      };
  assign chain_push_entry[1] = '{
          head: ingress_buffer_chain_s1.head[ADDRESS_W-1:0],
          cells: ingress_buffer_chain_s1.cells
      };

  mlw_ram_fifo #(
      .WIDTH     ($bits(chain_entry_t)),
      .DEPTH     (CHAIN_DEPTH),
      .PUSH_PORTS(2)
  ) u_chain_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (chain_push),
      .push_data (chain_push_entry),
      .pop       (chain_pop),
      .head_valid(chain_head_valid),
      .head_data (chain_head),
      .count     (chain_count)
  );

  assign buffer_queue_chain_pause = (chain_count >= CHAIN_COUNT_W'(CHAIN_PAUSE_LEVEL));

  // RECLAIM WALKER
  mlw_reclaim_walker #(
      .NUM_CELLS(NUM_CELLS)
  ) u_walker (
      .clk         (clk),
      .rst_n       (rst_n),
      .chain_valid (chain_head_valid),
      .chain_head  (chain_head.head),
      .chain_cells (chain_head.cells),
      .chain_pop   (chain_pop),
      .link_read   (walker_link_read),
      .link_address(walker_link_address),
      .link_data   (link_b_read_data),
      .free_valid  (walker_free_valid),
      .free_cell   (walker_free_cell)
  );

  // FREE CELL COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_free_cells <= count_t'(NUM_CELLS);
    end else if (ingress_buffer_write_s1 || ingress_buffer_chain_valid_s1 ||
                 queue_buffer_chain_valid) begin
      buffer_free_cells <= buffer_free_cells - count_t'(ingress_buffer_write_s1) +
          (ingress_buffer_chain_valid_s1 ? count_t'(ingress_buffer_chain_s1.cells) : '0) +
          (queue_buffer_chain_valid ? count_t'(queue_buffer_chain.cells) : '0);
    end
  end

endmodule
