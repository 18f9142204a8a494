// Saturating statistics counter that adds an amount and keeps the amount of a clear's cycle.
module mlw_stat_counter #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned AMOUNT_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [AMOUNT_W-1:0] amount,
    output logic [WIDTH-1:0] count
);

  logic [WIDTH-1:0] base;
  logic [  WIDTH:0] sum;

  assign base = clear ? '0 : count;
  assign sum  = (WIDTH + 1)'(base) + (WIDTH + 1)'(amount);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear || amount != '0) begin
      count <= sum[WIDTH] ? '1 : sum[WIDTH-1:0];
    end
  end

endmodule
