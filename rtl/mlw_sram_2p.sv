// Two-port (one read, one write) RAM wrapper.
module mlw_sram_2p #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic read_enable,
    input logic [ADDR_W-1:0] read_address,
    output logic [WIDTH-1:0] read_data,
    input logic write_enable,
    input logic [ADDR_W-1:0] write_address,
    input logic [WIDTH-1:0] write_data
);

`ifdef MLW_SYNTHESIS

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 1024;
  localparam int unsigned MACRO_ADDR_W = 10;
  localparam int unsigned WIDE_SLICE_W = 32;
  localparam int unsigned NARROW_SLICE_W = 16;
  localparam int unsigned SHALLOW_DEPTH = 64;
  localparam int unsigned SHALLOW_ADDR_W = 6;

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        storage[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= storage[read_address];
      end
    end

  end else if (DEPTH <= SHALLOW_DEPTH) begin : g_shallow

    // A shallow array takes the 64-word macros, which are far smaller than the 1,024-word ones
    localparam int unsigned SLICES = (WIDTH + WIDE_SLICE_W - 1) / WIDE_SLICE_W;
    localparam int unsigned PADDED_W = SLICES * WIDE_SLICE_W;

    logic [PADDED_W-1:0] padded_write_data;
    logic [PADDED_W-1:0] padded_read_data;
    logic [SHALLOW_ADDR_W-1:0] shallow_read_address;
    logic [SHALLOW_ADDR_W-1:0] shallow_write_address;

    assign padded_write_data = PADDED_W'(write_data);
    assign shallow_read_address = SHALLOW_ADDR_W'(read_address);
    assign shallow_write_address = SHALLOW_ADDR_W'(write_address);

    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      localparam int unsigned LSB = slice * WIDE_SLICE_W;
      logic [WIDE_SLICE_W-1:0] unused_a_data;

      RM_IHPSG13_2P_64x32_c2 u_macro (
          .A_CLK (clk),
          .A_MEN (write_enable),
          .A_WEN (1'b1),
          .A_REN (1'b0),
          .A_ADDR(shallow_write_address),
          .A_DIN (padded_write_data[LSB+:WIDE_SLICE_W]),
          .A_DLY (1'b1),
          .A_DOUT(unused_a_data),
          .B_CLK (clk),
          .B_MEN (read_enable),
          .B_WEN (1'b0),
          .B_REN (1'b1),
          .B_ADDR(shallow_read_address),
          .B_DIN ('0),
          .B_DLY (1'b1),
          .B_DOUT(padded_read_data[LSB+:WIDE_SLICE_W])
      );
    end

    assign read_data = padded_read_data[WIDTH-1:0];

  end else begin : g_macros

    // Width is covered by 32-bit slices and at most one 16-bit slice at the top
    localparam int unsigned REMAINDER_W = WIDTH % WIDE_SLICE_W;
    localparam int unsigned WIDE_SLICES = WIDTH / WIDE_SLICE_W + ((REMAINDER_W > NARROW_SLICE_W) ? 1 : 0);
    localparam int unsigned NARROW_SLICES = (REMAINDER_W > 0 && REMAINDER_W <= NARROW_SLICE_W) ? 1 : 0;
    localparam int unsigned PADDED_W = WIDE_SLICES * WIDE_SLICE_W + NARROW_SLICES * NARROW_SLICE_W;
    localparam int unsigned BLOCKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned BLOCK_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;
    localparam int unsigned WIDE_ADDR_W = BLOCK_W + MACRO_ADDR_W;

    logic [WIDE_ADDR_W-1:0] wide_read_address;
    logic [WIDE_ADDR_W-1:0] wide_write_address;
    logic [BLOCK_W-1:0] read_block;
    logic [BLOCK_W-1:0] write_block;
    logic [PADDED_W-1:0] padded_write_data;
    logic [BLOCKS-1:0][PADDED_W-1:0] block_read_data;
    logic [BLOCK_W-1:0] read_block_held;  // selects the block that answered the last read

    assign wide_read_address = WIDE_ADDR_W'(read_address);
    assign wide_write_address = WIDE_ADDR_W'(write_address);
    assign read_block = (BLOCKS > 1) ? wide_read_address[WIDE_ADDR_W-1:MACRO_ADDR_W] : '0;
    assign write_block = (BLOCKS > 1) ? wide_write_address[WIDE_ADDR_W-1:MACRO_ADDR_W] : '0;
    assign padded_write_data = PADDED_W'(write_data);

    // Port A writes and port B reads. The DLY inputs must be tied high on the 2P macros.
    for (genvar block_index = 0; block_index < BLOCKS; block_index++) begin : g_block
      logic block_write;
      logic block_read;

      assign block_write = write_enable && (write_block == BLOCK_W'(block_index));
      assign block_read  = read_enable && (read_block == BLOCK_W'(block_index));

      for (genvar slice = 0; slice < WIDE_SLICES; slice++) begin : g_wide
        localparam int unsigned LSB = slice * WIDE_SLICE_W;
        logic [WIDE_SLICE_W-1:0] unused_a_data;

        RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (block_write),
            .A_WEN      (1'b1),
            .A_REN      (1'b0),
            .A_ADDR     (wide_write_address[MACRO_ADDR_W-1:0]),
            .A_DIN      (padded_write_data[LSB+:WIDE_SLICE_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (unused_a_data),
            .A_BM       ({WIDE_SLICE_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0),
            .B_CLK      (clk),
            .B_MEN      (block_read),
            .B_WEN      (1'b0),
            .B_REN      (1'b1),
            .B_ADDR     (wide_read_address[MACRO_ADDR_W-1:0]),
            .B_DIN      ('0),
            .B_DLY      (1'b1),
            .B_DOUT     (block_read_data[block_index][LSB+:WIDE_SLICE_W]),
            .B_BM       ('0),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN ('0),
            .B_BIST_BM  ('0)
        );
      end

      for (genvar slice = 0; slice < NARROW_SLICES; slice++) begin : g_narrow
        localparam int unsigned LSB = WIDE_SLICES * WIDE_SLICE_W;
        logic [NARROW_SLICE_W-1:0] unused_a_data;

        RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (block_write),
            .A_WEN      (1'b1),
            .A_REN      (1'b0),
            .A_ADDR     (wide_write_address[MACRO_ADDR_W-1:0]),
            .A_DIN      (padded_write_data[LSB+:NARROW_SLICE_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (unused_a_data),
            .A_BM       ({NARROW_SLICE_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0),
            .B_CLK      (clk),
            .B_MEN      (block_read),
            .B_WEN      (1'b0),
            .B_REN      (1'b1),
            .B_ADDR     (wide_read_address[MACRO_ADDR_W-1:0]),
            .B_DIN      ('0),
            .B_DLY      (1'b1),
            .B_DOUT     (block_read_data[block_index][LSB+:NARROW_SLICE_W]),
            .B_BM       ('0),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN ('0),
            .B_BIST_BM  ('0)
        );
      end
    end

    // The select is data path, like the macro output it steers, so it has no reset
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_block_held <= read_block;
      end
    end

    assign read_data = block_read_data[read_block_held][WIDTH-1:0];

  end

`else

  // BEHAVIORAL MODEL
  // A word reads as X until it is first written, and so does a word read in the cycle it is
  // written, because the macros do not forward between their ports.
  logic [WIDTH-1:0] storage [DEPTH];
  logic [DEPTH-1:0] written;

  initial begin
    written = '0;
  end

  always @(posedge clk) begin
    if (write_enable) begin
      storage[write_address] <= write_data;
      written[write_address] <= 1'b1;
    end
    if (read_enable) begin
      if (written[read_address] && !(write_enable && write_address == read_address)) begin
        read_data <= storage[read_address];
      end else begin
        read_data <= 'x;
      end
    end
  end

`endif

endmodule
