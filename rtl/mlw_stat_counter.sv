// Saturating statistics counter with a synchronous clear.
module mlw_stat_counter #(
  parameter int unsigned WIDTH = 32
) (
  input logic clk,
  input logic rst_n,
  input logic clear,
  input logic increment,
  output logic [WIDTH-1:0] count
);

  logic count_full;

  assign count_full = &count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= '0;
    end else if (increment && !count_full) begin
      count <= count + WIDTH'(1);
    end
  end

endmodule
