// Block-level invariants: cell ownership, cell and entry conservation.
module mlw_tm_checker
  import mlw_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned NUM_CLASSES = 8,
  parameter int unsigned NUM_CELLS = 4096,
  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES
) (
  input logic clk,
  input logic rst_n,

  input logic ingress_buffer_write_s1,
  input cell_id_t buffer_ingress_cell_s1,
  input logic ingress_buffer_link_s1,
  input cell_id_t ingress_buffer_link_cell_s1,
  input logic ingress_buffer_chain_valid_s1,
  input chain_t ingress_buffer_chain_s1,
  input logic queue_buffer_chain_valid,
  input chain_t queue_buffer_chain,
  input count_t buffer_free_cells,
  input count_t queue_free_entries,
  input count_t [NUM_QUEUES-1:0] queue_frames
);

  // SHADOW CELL STATE
  // The shadow is a software model updated in order within one edge, so it uses blocking
  // assignments in clocked blocks.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off SYNCASYNCNET */
  bit in_use[NUM_CELLS];
  cell_id_t shadow_link[NUM_CELLS];
  int unsigned used_cells;
  int unsigned violations = 0;
  bit armed = 1'b0;  // set by the first reset, because the state before it is random

  function automatic int unsigned free_chain(chain_t chain, string source);
    cell_id_t current;
    int unsigned freed;
    current = chain.head;
    freed = 0;
    for (int unsigned step = 0; step < int'(chain.cells); step++) begin
      if (!in_use[current]) begin
        $error("%s chain frees cell %0d that is not in use", source, current);
        violations++;
      end
      in_use[current] = 1'b0;
      freed++;
      if (step + 1 == int'(chain.cells)) begin
        if (current != chain.tail) begin
          $error("%s chain from %0d ends at %0d, not at its tail %0d", source, chain.head, current,
                 chain.tail);
          violations++;
        end
      end else begin
        current = shadow_link[current];
      end
    end
    return freed;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed = 1'b1;
      for (int unsigned index = 0; index < NUM_CELLS; index++) begin
        in_use[index] = 1'b0;
      end
      used_cells = 0;
    end else if (armed) begin
      if (ingress_buffer_chain_valid_s1) begin
        used_cells -= free_chain(ingress_buffer_chain_s1, "write-slot");
      end
      if (queue_buffer_chain_valid) begin
        used_cells -= free_chain(queue_buffer_chain, "release");
      end
      if (ingress_buffer_write_s1) begin
        if (in_use[buffer_ingress_cell_s1]) begin
          $error("cell %0d written while it still holds data", buffer_ingress_cell_s1);
          violations++;
        end
        in_use[buffer_ingress_cell_s1] = 1'b1;
        used_cells++;
        if (ingress_buffer_link_s1) begin
          shadow_link[ingress_buffer_link_cell_s1] = buffer_ingress_cell_s1;
        end
      end
    end
  end

  // CELL CONSERVATION
  // Checked on the falling edge, after the shadow and the free count have both taken the
  // rising edge's updates.
  always @(negedge clk) begin
    if (armed && rst_n && (int'(buffer_free_cells) + used_cells != NUM_CELLS)) begin
      $error("cell conservation: free %0d + in use %0d != %0d", buffer_free_cells, used_cells,
             NUM_CELLS);
      violations++;
    end
  end

  /* verilator lint_on BLKSEQ */
  /* verilator lint_on SYNCASYNCNET */

  // ENTRY CONSERVATION
  int unsigned queued_frames;
  always_comb begin
    queued_frames = 0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      queued_frames += int'(queue_frames[queue]);
    end
  end

  property entries_conserved;
    @(posedge clk) disable iff (!rst_n || !armed) int'(queue_free_entries) + queued_frames <= NUM_CELLS;
  endproperty
  assert_entries_conserved :
  assert property (entries_conserved);

  final begin
    if (violations != 0) begin
      $display("mlw_tm_checker: %0d invariant violations", violations);
    end
  end

endmodule

bind mlw_tm mlw_tm_checker #(
  .NUM_PORTS  (NUM_PORTS),
  .NUM_CLASSES(NUM_CLASSES),
  .NUM_CELLS  (NUM_CELLS)
) u_tm_checker (
  .clk                          (clk),
  .rst_n                        (rst_sync_n),
  .ingress_buffer_write_s1      (ingress_buffer_write_s1),
  .buffer_ingress_cell_s1       (buffer_ingress_cell_s1),
  .ingress_buffer_link_s1       (ingress_buffer_link_s1),
  .ingress_buffer_link_cell_s1  (ingress_buffer_link_cell_s1),
  .ingress_buffer_chain_valid_s1(ingress_buffer_chain_valid_s1),
  .ingress_buffer_chain_s1      (ingress_buffer_chain_s1),
  .queue_buffer_chain_valid     (queue_buffer_chain_valid),
  .queue_buffer_chain           (queue_buffer_chain),
  .buffer_free_cells            (buffer_free_cells),
  .queue_free_entries           (queue_free_entries),
  .queue_frames                 (queue_frames)
);
