// Round-robin arbiter with an urgent request class served first.
module mlw_rr_arbiter #(
    parameter  int unsigned WIDTH   = 16,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [WIDTH-1:0] request,
    input logic [WIDTH-1:0] urgent,
    input logic advance,  // the grant was taken; move the pointer one past it

    output logic grant_valid,
    output logic [WIDTH-1:0] grant,
    output logic [INDEX_W-1:0] grant_index
);

  logic [INDEX_W-1:0] pointer;
  logic [  WIDTH-1:0] urgent_request;
  logic [  WIDTH-1:0] candidates;

  assign urgent_request = request & urgent;
  assign candidates = (urgent_request != '0) ? urgent_request : request;

  // SEARCH FROM THE POINTER
  always_comb begin
    logic found;
    found = 1'b0;
    grant_index = '0;
    for (int unsigned offset = 0; offset < WIDTH; offset++) begin
      logic [INDEX_W:0] position;
      position = {1'b0, pointer} + (INDEX_W + 1)'(offset);
      if (position >= (INDEX_W + 1)'(WIDTH)) begin
        position = position - (INDEX_W + 1)'(WIDTH);
      end
      if (!found && candidates[position[INDEX_W-1:0]]) begin
        found = 1'b1;
        grant_index = position[INDEX_W-1:0];
      end
    end
  end

  assign grant_valid = (candidates != '0);
  assign grant = grant_valid ? (WIDTH'(1) << grant_index) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (advance && grant_valid) begin
      pointer <= (grant_index == INDEX_W'(WIDTH - 1)) ? '0 : grant_index + 1'b1;
    end
  end

endmodule
