// Entry pool: fresh counter, a small stack of spare entries and a paired free list in RAM.
module mlw_entry_pool
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 4096,
    localparam int unsigned ENTRY_ADDR_W = $clog2(NUM_CELLS),
    localparam int unsigned STASH_DEPTH = NUM_CELLS / 2,
    localparam int unsigned STASH_ADDR_W = $clog2(STASH_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION
    input logic state_pool_allocate,
    output logic pool_state_available,
    output entry_id_t pool_state_entry,

    // FREES
    input logic state_pool_dequeue_valid,
    input entry_id_t state_pool_dequeue_entry,
    input logic state_pool_pushout_valid,
    input entry_id_t state_pool_pushout_entry,

    // STATUS
    output count_t queue_free_entries
);

  // Spill at six and refill at two keep at least one spare while the stash holds entries, and
  // never more than eight spares.
  localparam int unsigned SPARE_DEPTH = 8;
  localparam int unsigned SPARE_INDEX_W = 3;
  localparam int unsigned SPARE_COUNT_W = SPARE_INDEX_W + 1;
  localparam int unsigned SPILL_LEVEL = 6;
  localparam int unsigned FILL_LEVEL = 2;

  typedef logic [ENTRY_ADDR_W-1:0] entry_index_t;
  typedef logic [SPARE_COUNT_W-1:0] spare_count_t;

  // SPARE STACK
  entry_index_t [SPARE_DEPTH-1:0] spare;
  entry_index_t [SPARE_DEPTH-1:0] spare_next;
  spare_count_t spare_count;
  spare_count_t spare_count_next;
  spare_count_t spare_kept;
  spare_count_t spare_top;
  logic spare_empty;

  // FRESH COUNTER
  count_t fresh_next;
  logic fresh_available;

  // STASH RAM
  logic [STASH_ADDR_W-1:0] stash_write_pointer;
  logic [STASH_ADDR_W-1:0] stash_read_pointer;
  logic [STASH_ADDR_W:0] stash_words;
  logic [2*ENTRY_ADDR_W-1:0] stash_write_data;
  logic [2*ENTRY_ADDR_W-1:0] stash_read_data;
  logic stash_spill;
  logic stash_fill;
  logic stash_fill_pending;  // read data arrives this cycle

  // ALLOCATION
  logic take_spare;
  logic take_fresh;

  assign spare_empty = (spare_count == '0);
  assign fresh_available = (fresh_next != count_t'(NUM_CELLS));
  assign pool_state_available = !spare_empty || fresh_available;
  assign pool_state_entry = spare_empty ? entry_id_t'(fresh_next[ENTRY_ADDR_W-1:0])
                                        : entry_id_t'(spare[spare_count[SPARE_INDEX_W-1:0]-SPARE_INDEX_W'(1)]);
  assign take_spare = state_pool_allocate && !spare_empty;
  assign take_fresh = state_pool_allocate && spare_empty;

  // Entry ids are carried at full width, so a smaller build leaves the top bits unused.
  if (ENTRY_ADDR_W < ENTRY_W) begin : g_narrow_entry
    logic [ENTRY_W-ENTRY_ADDR_W-1:0] free_entry_unused;
    assign free_entry_unused = state_pool_dequeue_entry[ENTRY_W-1:ENTRY_ADDR_W]
        ^ state_pool_pushout_entry[ENTRY_W-1:ENTRY_ADDR_W];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_next <= '0;
    end else if (take_fresh) begin
      fresh_next <= fresh_next + count_t'(1);
    end
  end

  // SPILL AND FILL
  assign stash_spill = (spare_count >= spare_count_t'(SPILL_LEVEL));
  assign stash_fill = (stash_words != '0)
      && ((spare_count + (stash_fill_pending ? spare_count_t'(2) : '0))
          <= spare_count_t'(FILL_LEVEL));
  assign spare_top = spare_count - spare_count_t'(take_spare);
  assign stash_write_data = {
    spare[spare_top[SPARE_INDEX_W-1:0]-SPARE_INDEX_W'(2)],
    spare[spare_top[SPARE_INDEX_W-1:0]-SPARE_INDEX_W'(1)]
  };

  mlw_sram_2p #(
      .DEPTH(STASH_DEPTH),
      .WIDTH(2 * ENTRY_ADDR_W)
  ) u_stash (
      .clk          (clk),
      .read_enable  (stash_fill),
      .read_address (stash_read_pointer),
      .read_data    (stash_read_data),
      .write_enable (stash_spill),
      .write_address(stash_write_pointer),
      .write_data   (stash_write_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_write_pointer <= '0;
    end else if (stash_spill) begin
      stash_write_pointer <= stash_write_pointer + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_read_pointer <= '0;
    end else if (stash_fill) begin
      stash_read_pointer <= stash_read_pointer + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_words <= '0;
      stash_fill_pending <= 1'b0;
    end else begin
      stash_words <= stash_words + (STASH_ADDR_W + 1)'(stash_spill)
          - (STASH_ADDR_W + 1)'(stash_fill);
      stash_fill_pending <= stash_fill;
    end
  end

  // SPARE STACK UPDATE
  // Removals leave from the top, then refilled and freed entries are pushed in a fixed order.
  always_comb begin
    spare_kept = spare_top - (stash_spill ? spare_count_t'(2) : '0);
    spare_next = spare;
    spare_count_next = spare_kept;
    if (stash_fill_pending) begin
      spare_next[spare_count_next[SPARE_INDEX_W-1:0]] = stash_read_data[ENTRY_ADDR_W-1:0];
      spare_count_next = spare_count_next + spare_count_t'(1);
      spare_next[spare_count_next[SPARE_INDEX_W-1:0]] = stash_read_data[2*ENTRY_ADDR_W-1:ENTRY_ADDR_W];
      spare_count_next = spare_count_next + spare_count_t'(1);
    end
    if (state_pool_dequeue_valid) begin
      spare_next[spare_count_next[SPARE_INDEX_W-1:0]] = state_pool_dequeue_entry[ENTRY_ADDR_W-1:0];
      spare_count_next = spare_count_next + spare_count_t'(1);
    end
    if (state_pool_pushout_valid) begin
      spare_next[spare_count_next[SPARE_INDEX_W-1:0]] = state_pool_pushout_entry[ENTRY_ADDR_W-1:0];
      spare_count_next = spare_count_next + spare_count_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_count <= '0;
    end else begin
      spare_count <= spare_count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare <= '0;
    end else begin
      spare <= spare_next;
    end
  end

  // FREE COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_free_entries <= count_t'(NUM_CELLS);
    end else begin
      queue_free_entries <= queue_free_entries + count_t'(state_pool_dequeue_valid)
          + count_t'(state_pool_pushout_valid) - count_t'(state_pool_allocate);
    end
  end

endmodule
