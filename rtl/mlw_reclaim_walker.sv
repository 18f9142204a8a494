// Reclaim walker: returns the cells of released chains to their banks, one cell a cycle.
module mlw_reclaim_walker
  import mlw_pkg::*;
#(
    parameter  int unsigned NUM_CELLS = 4096,
    localparam int unsigned ADDRESS_W = $clog2(NUM_CELLS)
) (
    input logic clk,
    input logic rst_n,

    // CHAIN FIFO HEAD
    input logic chain_valid,
    input logic [ADDRESS_W-1:0] chain_head,
    input frame_cells_t chain_cells,
    output logic chain_pop,

    // LINK COPY B
    output logic link_read,
    output logic [ADDRESS_W-1:0] link_address,
    input logic [ADDRESS_W-1:0] link_data,

    // FREE LISTS
    output logic free_valid,
    output logic [ADDRESS_W-1:0] free_cell
);

  logic active;
  logic from_link;  // the current cell is the link read of the previous cycle
  logic [ADDRESS_W-1:0] loaded_cell;
  frame_cells_t remaining;
  logic last;
  logic [ADDRESS_W-1:0] current_cell;

  // The link RAM output feeds the next link read address directly. This one-cycle loop is what
  // lets the walker step one cell every cycle.
  assign current_cell = from_link ? link_data : loaded_cell;
  assign last = (remaining == frame_cells_t'(1));

  assign free_valid = active;
  assign free_cell = current_cell;
  assign link_read = active && !last;
  assign link_address = current_cell;
  assign chain_pop = chain_valid && (!active || last);

  // WALK STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (!active || last) begin
      active <= chain_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_link <= 1'b0;
    end else if (active || chain_pop) begin
      from_link <= !chain_pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining <= '0;
    end else if (chain_pop) begin
      remaining <= chain_cells;
    end else if (active) begin
      remaining <= remaining - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_cell <= '0;
    end else if (chain_pop) begin
      loaded_cell <= chain_head;
    end
  end

endmodule
