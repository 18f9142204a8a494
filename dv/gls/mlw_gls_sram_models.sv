// X-pessimistic models of the SG13G2 SRAM macros for the gate-level checks.
`timescale 1ns / 1ps

// An unknown enable, address or mask bit makes the words it may touch unknown, and a read that
// meets a write to the same word on the other port returns X, so the netlist cannot lean on a
// value that the macro does not promise.
module mlw_gls_sram_core #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32,
    parameter bit CHECK_DELAY = 1'b1,
    parameter NAME = "sram",
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic a_clk,
    input logic a_enable,
    input logic a_write,
    input logic a_read,
    input logic [ADDR_W-1:0] a_address,
    input logic [WIDTH-1:0] a_data,
    input logic [WIDTH-1:0] a_mask,
    input logic a_delay,
    input logic a_bist,
    output logic [WIDTH-1:0] a_q,
    input logic b_clk,
    input logic b_enable,
    input logic b_write,
    input logic b_read,
    input logic [ADDR_W-1:0] b_address,
    input logic [WIDTH-1:0] b_data,
    input logic [WIDTH-1:0] b_mask,
    input logic b_delay,
    input logic b_bist,
    output logic [WIDTH-1:0] b_q
);

  logic [WIDTH-1:0] memory  [DEPTH];
  logic [WIDTH-1:0] unknown;

  assign unknown = 'x;

  function automatic logic [WIDTH-1:0] merge(logic [WIDTH-1:0] old, logic [WIDTH-1:0] data,
                                             logic [WIDTH-1:0] mask);
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      case (mask[bit_index])
        1'b1: word[bit_index] = data[bit_index];
        1'b0: word[bit_index] = old[bit_index];
        default: word[bit_index] = (old[bit_index] === data[bit_index]) ? old[bit_index] : 1'bx;
      endcase
    end
    return word;
  endfunction

  task automatic write_word(logic write_known, logic [ADDR_W-1:0] address, logic [WIDTH-1:0] data,
                            logic [WIDTH-1:0] mask);
    logic [WIDTH-1:0] effective_mask;
    effective_mask = write_known ? mask : (mask & unknown);
    if ((^address) === 1'bx) begin
      for (int word = 0; word < DEPTH; word++) begin
        memory[word] = merge(memory[word], data, effective_mask & unknown);
      end
    end else if (address < DEPTH) begin
      memory[address] = merge(memory[address], data, effective_mask);
    end
  endtask

  // Both ports share one clock in this design, so one process takes both and applies the reads
  // before the writes of the same edge.
  task automatic port_edge(string port, logic enable, logic write, logic read,
                           logic [ADDR_W-1:0] address, logic delay, logic bist, output logic active,
                           output logic write_active, output logic write_known,
                           output logic read_active, output logic [WIDTH-1:0] read_value);
    if (bist !== 1'b0) begin
      $display("FAIL %0t %s port %s: BIST enable is %b", $time, NAME, port, bist);
      $finish;
    end
    active = (enable !== 1'b0);
    write_active = active && (write !== 1'b0);
    write_known = (enable === 1'b1) && (write === 1'b1);
    read_active = active && (read !== 1'b0);
    if (active && CHECK_DELAY && delay !== 1'b1) begin
      $display("FAIL %0t %s port %s: DLY is %b, not tied to 1", $time, NAME, port, delay);
      $finish;
    end
    if (enable !== 1'b1 || read !== 1'b1 || (^address) === 1'bx || address >= DEPTH) begin
      read_value = 'x;
    end else begin
      read_value = memory[address];
    end
  endtask

  logic a_active, a_write_active, a_write_known, a_read_active;
  logic b_active, b_write_active, b_write_known, b_read_active;
  logic [WIDTH-1:0] a_read_value, b_read_value;
  logic [WIDTH-1:0] a_next, b_next;

  always @(posedge a_clk) begin
    a_next = a_q;
    b_next = b_q;
    port_edge("A", a_enable, a_write, a_read, a_address, a_delay, a_bist, a_active, a_write_active,
              a_write_known, a_read_active, a_read_value);
    port_edge("B", b_enable, b_write, b_read, b_address, b_delay, b_bist, b_active, b_write_active,
              b_write_known, b_read_active, b_read_value);
    if (a_read_active) a_next = a_read_value;
    if (b_read_active) b_next = b_read_value;

    // Read of a word that the other port writes at the same edge
    if (a_read_active && b_write_active && (a_address === b_address || (^b_address) === 1'bx)) begin
      a_next = 'x;
    end
    if (b_read_active && a_write_active && (b_address === a_address || (^a_address) === 1'bx)) begin
      b_next = 'x;
    end

    // A write with its own read returns the new word, as the macro does
    if (a_write_active) begin
      write_word(a_write_known, a_address, a_data, a_mask);
      if (a_read_active) a_next = a_write_known ? memory[a_address] : 'x;
    end
    if (b_write_active) begin
      write_word(b_write_known, b_address, b_data, b_mask);
      if (b_read_active) b_next = b_write_known ? memory[b_address] : 'x;
    end
    a_q <= a_next;
    b_q <= b_next;
  end

  // The two clocks are one net in every wrapper, and a second clock would need its own process.
  always @(posedge b_clk) begin
    if (b_clk !== a_clk) begin
      $display("FAIL %0t %s: port B is clocked apart from port A", $time, NAME);
      $finish;
    end
  end

endmodule

module RM_IHPSG13_2P_1024x16_c2_bm_bist (
    input A_CLK,
    input A_MEN,
    input A_WEN,
    input A_REN,
    input [9:0] A_ADDR,
    input [15:0] A_DIN,
    input A_DLY,
    output [15:0] A_DOUT,
    input [15:0] A_BM,
    input A_BIST_CLK,
    input A_BIST_EN,
    input A_BIST_MEN,
    input A_BIST_WEN,
    input A_BIST_REN,
    input [9:0] A_BIST_ADDR,
    input [15:0] A_BIST_DIN,
    input [15:0] A_BIST_BM,
    input B_CLK,
    input B_MEN,
    input B_WEN,
    input B_REN,
    input [9:0] B_ADDR,
    input [15:0] B_DIN,
    input B_DLY,
    output [15:0] B_DOUT,
    input [15:0] B_BM,
    input B_BIST_CLK,
    input B_BIST_EN,
    input B_BIST_MEN,
    input B_BIST_WEN,
    input B_BIST_REN,
    input [9:0] B_BIST_ADDR,
    input [15:0] B_BIST_DIN,
    input [15:0] B_BIST_BM
);

  mlw_gls_sram_core #(
      .DEPTH(1024),
      .WIDTH(16),
      .NAME ("RM_IHPSG13_2P_1024x16_c2_bm_bist")
  ) u_core (
      .a_clk    (A_CLK),
      .a_enable (A_MEN),
      .a_write  (A_WEN),
      .a_read   (A_REN),
      .a_address(A_ADDR),
      .a_data   (A_DIN),
      .a_mask   (A_BM),
      .a_delay  (A_DLY),
      .a_bist   (A_BIST_EN),
      .a_q      (A_DOUT),
      .b_clk    (B_CLK),
      .b_enable (B_MEN),
      .b_write  (B_WEN),
      .b_read   (B_REN),
      .b_address(B_ADDR),
      .b_data   (B_DIN),
      .b_mask   (B_BM),
      .b_delay  (B_DLY),
      .b_bist   (B_BIST_EN),
      .b_q      (B_DOUT)
  );

endmodule

module RM_IHPSG13_2P_1024x32_c2_bm_bist (
    input A_CLK,
    input A_MEN,
    input A_WEN,
    input A_REN,
    input [9:0] A_ADDR,
    input [31:0] A_DIN,
    input A_DLY,
    output [31:0] A_DOUT,
    input [31:0] A_BM,
    input A_BIST_CLK,
    input A_BIST_EN,
    input A_BIST_MEN,
    input A_BIST_WEN,
    input A_BIST_REN,
    input [9:0] A_BIST_ADDR,
    input [31:0] A_BIST_DIN,
    input [31:0] A_BIST_BM,
    input B_CLK,
    input B_MEN,
    input B_WEN,
    input B_REN,
    input [9:0] B_ADDR,
    input [31:0] B_DIN,
    input B_DLY,
    output [31:0] B_DOUT,
    input [31:0] B_BM,
    input B_BIST_CLK,
    input B_BIST_EN,
    input B_BIST_MEN,
    input B_BIST_WEN,
    input B_BIST_REN,
    input [9:0] B_BIST_ADDR,
    input [31:0] B_BIST_DIN,
    input [31:0] B_BIST_BM
);

  mlw_gls_sram_core #(
      .DEPTH(1024),
      .WIDTH(32),
      .NAME ("RM_IHPSG13_2P_1024x32_c2_bm_bist")
  ) u_core (
      .a_clk    (A_CLK),
      .a_enable (A_MEN),
      .a_write  (A_WEN),
      .a_read   (A_REN),
      .a_address(A_ADDR),
      .a_data   (A_DIN),
      .a_mask   (A_BM),
      .a_delay  (A_DLY),
      .a_bist   (A_BIST_EN),
      .a_q      (A_DOUT),
      .b_clk    (B_CLK),
      .b_enable (B_MEN),
      .b_write  (B_WEN),
      .b_read   (B_REN),
      .b_address(B_ADDR),
      .b_data   (B_DIN),
      .b_mask   (B_BM),
      .b_delay  (B_DLY),
      .b_bist   (B_BIST_EN),
      .b_q      (B_DOUT)
  );

endmodule

// This macro has no byte mask and no BIST pins.
module RM_IHPSG13_2P_64x32_c2 (
    input A_CLK,
    input A_MEN,
    input A_WEN,
    input A_REN,
    input [5:0] A_ADDR,
    input [31:0] A_DIN,
    input A_DLY,
    output [31:0] A_DOUT,
    input B_CLK,
    input B_MEN,
    input B_WEN,
    input B_REN,
    input [5:0] B_ADDR,
    input [31:0] B_DIN,
    input B_DLY,
    output [31:0] B_DOUT
);

  mlw_gls_sram_core #(
      .DEPTH(64),
      .WIDTH(32),
      .NAME ("RM_IHPSG13_2P_64x32_c2")
  ) u_core (
      .a_clk    (A_CLK),
      .a_enable (A_MEN),
      .a_write  (A_WEN),
      .a_read   (A_REN),
      .a_address(A_ADDR),
      .a_data   (A_DIN),
      .a_mask   ('1),
      .a_delay  (A_DLY),
      .a_bist   (1'b0),
      .a_q      (A_DOUT),
      .b_clk    (B_CLK),
      .b_enable (B_MEN),
      .b_write  (B_WEN),
      .b_read   (B_REN),
      .b_address(B_ADDR),
      .b_data   (B_DIN),
      .b_mask   ('1),
      .b_delay  (B_DLY),
      .b_bist   (1'b0),
      .b_q      (B_DOUT)
  );

endmodule
