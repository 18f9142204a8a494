// Single-port RAM wrapper.
module mlw_sram_1p #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic enable,
    input logic write,
    input logic [ADDR_W-1:0] address,
    input logic [WIDTH-1:0] write_data,
    output logic [WIDTH-1:0] read_data
);

`ifdef MLW_SYNTHESIS

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 1024;
  localparam int unsigned MACRO_ADDR_W = 10;
  localparam int unsigned MACRO_WIDTH = 64;

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write) begin
        storage[address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_data <= storage[address];
      end
    end

  end else begin : g_macros

    localparam int unsigned BLOCKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned BLOCK_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;
    localparam int unsigned SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PADDED_W = SLICES * MACRO_WIDTH;
    localparam int unsigned WIDE_ADDR_W = BLOCK_W + MACRO_ADDR_W;

    logic [WIDE_ADDR_W-1:0] wide_address;
    logic [BLOCK_W-1:0] block;
    logic [MACRO_ADDR_W-1:0] macro_address;
    logic [PADDED_W-1:0] padded_write_data;
    logic [BLOCKS-1:0][PADDED_W-1:0] block_read_data;
    logic [BLOCK_W-1:0] read_block;  // selects the block that answered the last read

    assign wide_address = WIDE_ADDR_W'(address);
    assign block = (BLOCKS > 1) ? wide_address[WIDE_ADDR_W-1:MACRO_ADDR_W] : '0;
    assign macro_address = wide_address[MACRO_ADDR_W-1:0];
    assign padded_write_data = PADDED_W'(write_data);

    for (genvar block_index = 0; block_index < BLOCKS; block_index++) begin : g_block
      logic block_enable;

      assign block_enable = enable && (block == BLOCK_W'(block_index));

      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (block_enable),
            .A_WEN      (write),
            .A_REN      (!write),
            .A_ADDR     (macro_address),
            .A_DIN      (padded_write_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_DLY      (1'b1),
            .A_DOUT     (block_read_data[block_index][slice*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end
    end

    // The select is data path, like the macro output it steers, so it has no reset
    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_block <= block;
      end
    end

    assign read_data = block_read_data[read_block][WIDTH-1:0];

  end

`else

  // BEHAVIORAL MODEL
  // A word reads as X until it is first written, so a read of stale or missing data shows up.
  logic [WIDTH-1:0] storage [DEPTH];
  logic [DEPTH-1:0] written;

  initial begin
    written = '0;
  end

  always @(posedge clk) begin
    if (enable && write) begin
      storage[address] <= write_data;
      written[address] <= 1'b1;
    end
    if (enable && !write) begin
      read_data <= written[address] ? storage[address] : 'x;
    end
  end

`endif

endmodule
