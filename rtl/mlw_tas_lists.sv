// Admin and oper gate control lists, held in flops.
module mlw_tas_lists
  import mlw_tas_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned LIST_DEPTH = 64,
    localparam int unsigned INDEX_W = $clog2(LIST_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // APB WRITES
    input logic csr_lists_gates_write,
    input logic csr_lists_interval_write,
    input logic [INDEX_W-1:0] csr_lists_index,
    input logic [APB_DATA_W-1:0] csr_lists_data,

    // SWITCH
    input logic schedule_lists_switch,

    output list_entry_t [LIST_DEPTH-1:0] admin_list,
    output list_entry_t [LIST_DEPTH-1:0] oper_list
);

  localparam gates_t CLASS_PRESENT = gates_t'({MAX_CLASSES{1'b1}} >> (MAX_CLASSES - NUM_CLASSES));

  // ADMIN LIST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_list <= '0;
    end else begin
      for (int entry = 0; entry < LIST_DEPTH; entry++) begin
        if (csr_lists_gates_write && csr_lists_index == INDEX_W'(entry)) begin
          admin_list[entry].gates <= csr_lists_data[MAX_CLASSES-1:0] & CLASS_PRESENT;
          admin_list[entry].operation <= operation_e'(csr_lists_data[MAX_CLASSES+:2]);
        end
        if (csr_lists_interval_write && csr_lists_index == INDEX_W'(entry)) begin
          admin_list[entry].interval <= csr_lists_data;
        end
      end
    end
  end

  // OPER LIST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oper_list <= '0;
    end else if (schedule_lists_switch) begin
      oper_list <= admin_list;
    end
  end

endmodule
