// Write bank choice: the bank with the most free cells outside the read bank, ties round robin.
module mlw_bank_allocator
  import mlw_pkg::*;
#(
    parameter int unsigned FREE_W = 11
) (
    input logic clk,
    input logic rst_n,

    // BANK STATE
    input logic [NUM_BANKS-1:0] bank_ready,
    input logic [NUM_BANKS-1:0][FREE_W-1:0] bank_free,

    // READ AND WRITE
    input logic read_valid,
    input bank_id_t read_bank,
    input logic write,

    output logic ready,
    output bank_id_t bank,

    output logic avoid_valid,
    output bank_id_t avoid_bank
);

  logic [NUM_BANKS-1:0] read_busy;
  logic [NUM_BANKS-1:0] candidate;
  logic [NUM_BANKS-1:0] fullest;
  logic [NUM_BANKS-1:0] unused_grant;
  logic read_bank_ready;

  // CANDIDATES
  always_comb begin
    read_busy = '0;
    read_busy[read_bank] = read_valid;
    candidate = bank_ready & ~read_busy;
  end

  // MOST FREE CELLS
  always_comb begin
    for (int unsigned bank_index = 0; bank_index < NUM_BANKS; bank_index++) begin
      fullest[bank_index] = candidate[bank_index];
      for (int unsigned other = 0; other < NUM_BANKS; other++) begin
        if (candidate[other] && bank_free[other] > bank_free[bank_index]) begin
          fullest[bank_index] = 1'b0;
        end
      end
    end
  end

  // TIE BREAK
  mlw_rr_arbiter #(
      .WIDTH(NUM_BANKS)
  ) u_tie_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fullest),
      .urgent     ('0),
      .advance    (write),
      .grant_valid(ready),
      .grant      (unused_grant),
      .grant_index(bank)
  );

  // READ BANK AVOIDANCE
  // Raised in the next cycle when every bank with a cell ready was the read bank.
  assign read_bank_ready = read_valid && bank_ready[read_bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avoid_valid <= 1'b0;
    end else begin
      avoid_valid <= !ready && read_bank_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avoid_bank <= '0;
    end else if (!ready && read_bank_ready) begin
      avoid_bank <= read_bank;
    end
  end

endmodule
