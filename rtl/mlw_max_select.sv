// Combinational maximum of a set of keys by a balanced compare tree, lowest index on ties.
module mlw_max_select
  import mlw_pkg::*;
#(
    parameter  int unsigned INPUTS  = 8,
    localparam int unsigned INDEX_W = (INPUTS > 1) ? $clog2(INPUTS) : 1,
    localparam int unsigned LEVELS  = $clog2(INPUTS),
    localparam int unsigned PADDED  = 1 << LEVELS
) (
    input count_t [INPUTS-1:0] key,
    output logic [INDEX_W-1:0] max_index,
    output count_t max_key
);

  count_t [LEVELS:0][PADDED-1:0] level_key;
  logic [LEVELS:0][PADDED-1:0][INDEX_W-1:0] level_index;

  always_comb begin
    level_key   = '0;
    level_index = '0;
    for (int unsigned leaf = 0; leaf < INPUTS; leaf++) begin
      level_key[0][leaf]   = key[leaf];
      level_index[0][leaf] = INDEX_W'(leaf);
    end

    // The right operand wins only when strictly larger.
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned node = 0; node < (PADDED >> (level + 1)); node++) begin
        if (level_key[level][2*node+1] > level_key[level][2*node]) begin
          level_key[level+1][node]   = level_key[level][2*node+1];
          level_index[level+1][node] = level_index[level][2*node+1];
        end else begin
          level_key[level+1][node]   = level_key[level][2*node];
          level_index[level+1][node] = level_index[level][2*node];
        end
      end
    end
  end

  assign max_index = level_index[LEVELS][0];
  assign max_key   = level_key[LEVELS][0];

endmodule
