// Open time that follows each gate control list entry, per class, filled from the admin list.
module mlw_tas_open_table
  import mlw_tas_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned LIST_DEPTH = 64,
    localparam int unsigned INDEX_W = $clog2(LIST_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // FILL
    input logic csr_schedule_change_start,
    input list_entry_t [LIST_DEPTH-1:0] admin_list,
    input logic [LIST_LENGTH_W-1:0] admin_length,
    input interval_t admin_cycle_time,

    // SWITCH
    input logic schedule_lists_switch,

    // LOOKUP OF THE OPER LIST
    input logic schedule_table_read,
    input logic [INDEX_W-1:0] schedule_table_index,
    output open_t [NUM_CLASSES-1:0] table_schedule_run,  // one cycle after the read

    // FIRST ENTRY OF EACH LIST
    output open_t [NUM_CLASSES-1:0] table_schedule_admin_first_open,
    output open_t [NUM_CLASSES-1:0] table_schedule_admin_first_after,
    output interval_t table_schedule_admin_first_room,
    output open_t [NUM_CLASSES-1:0] table_schedule_oper_first_open,
    output open_t [NUM_CLASSES-1:0] table_schedule_oper_first_after,
    output interval_t table_schedule_oper_first_room
);

  localparam int unsigned ROW_W = NUM_CLASSES * OPEN_W;
  localparam int unsigned COUNT_W = INDEX_W + 1;

  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_ROWS,
    FILL_FIRST,
    FILL_AFTER
  } fill_state_e;

  // BANKS
  // The oper list reads one bank while the next list fills the other.
  logic oper_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oper_bank <= 1'b0;
    end else if (schedule_lists_switch) begin
      oper_bank <= !oper_bank;
    end
  end

  // BACKWARD FILL
  // Row i holds, per class, the sum of the intervals of entries i+1, i+2 and so on while the class
  // stays open, with entries from the list's last onwards counted as unlimited.
  fill_state_e fill_state;
  logic [COUNT_W-1:0] fill_index;
  open_t [NUM_CLASSES-1:0] fill_run;
  logic fill_tail;
  gates_t fill_next_gates;
  interval_t fill_next_interval;
  open_t [NUM_CLASSES-1:0] fill_row;
  interval_t first_length;
  interval_t first_room;

  assign fill_tail = fill_index + COUNT_W'(1) >= COUNT_W'(admin_length);
  assign fill_next_gates = admin_list[INDEX_W'(fill_index+COUNT_W'(1))].gates;
  assign fill_next_interval = admin_list[INDEX_W'(fill_index+COUNT_W'(1))].interval;
  assign first_length = (admin_length == LIST_LENGTH_W'(1) ||
      admin_list[0].interval > admin_cycle_time) ? admin_cycle_time : admin_list[0].interval;
  assign first_room = admin_cycle_time - first_length;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (fill_tail) begin
        fill_row[class_index] = OPEN_MAX;
      end else if (fill_next_gates[class_index]) begin
        fill_row[class_index] = open_sum(fill_next_interval, fill_run[class_index]);
      end else begin
        fill_row[class_index] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_state <= FILL_IDLE;
      fill_index <= '0;
    end else if (csr_schedule_change_start) begin
      fill_state <= FILL_ROWS;
      fill_index <= COUNT_W'(LIST_DEPTH - 1);
    end else begin
      case (fill_state)
        FILL_ROWS: begin
          fill_index <= fill_index - COUNT_W'(1);
          if (fill_index == '0) begin
            fill_state <= FILL_FIRST;
          end
        end
        FILL_FIRST: fill_state <= FILL_AFTER;
        FILL_AFTER: fill_state <= FILL_IDLE;
        default: fill_state <= FILL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_run <= '0;
    end else if (fill_state == FILL_ROWS) begin
      fill_run <= fill_row;
    end
  end

  // FIRST ENTRY
  // The open time from the cycle start, unlimited when the class never closes inside a cycle, and
  // the open time after entry 0 with the rest of the cycle behind it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_schedule_admin_first_open  <= '0;
      table_schedule_admin_first_after <= '0;
      table_schedule_admin_first_room  <= '0;
    end else if (fill_state == FILL_FIRST) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        open_t run;
        run = admin_list[0].gates[class_index] ?
            open_sum(admin_list[0].interval, fill_run[class_index]) : '0;
        table_schedule_admin_first_open[class_index] <=
            (INTERVAL_W'(run) < admin_cycle_time) ? run : OPEN_MAX;
      end
      table_schedule_admin_first_room <= first_room;
    end else if (fill_state == FILL_AFTER) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        table_schedule_admin_first_after[class_index] <= open_after(
            fill_run[class_index],
            table_schedule_admin_first_room,
            table_schedule_admin_first_open[class_index]
        );
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_schedule_oper_first_open  <= '0;
      table_schedule_oper_first_after <= '0;
      table_schedule_oper_first_room  <= '0;
    end else if (schedule_lists_switch) begin
      table_schedule_oper_first_open  <= table_schedule_admin_first_open;
      table_schedule_oper_first_after <= table_schedule_admin_first_after;
      table_schedule_oper_first_room  <= table_schedule_admin_first_room;
    end
  end

  // TABLE RAM
  logic [ROW_W-1:0] read_row;

  mlw_sram_2p #(
      .DEPTH(2 * LIST_DEPTH),
      .WIDTH(ROW_W)
  ) u_table (
      .clk          (clk),
      .read_enable  (schedule_table_read),
      .read_address ({oper_bank, schedule_table_index}),
      .read_data    (read_row),
      .write_enable (fill_state == FILL_ROWS),
      .write_address({!oper_bank, INDEX_W'(fill_index)}),
      .write_data   (fill_row)
  );

  assign table_schedule_run = read_row;

endmodule
