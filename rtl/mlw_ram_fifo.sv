// FIFO in two-port RAM behind a two-entry flop buffer, taking one or two pushes a cycle.
module mlw_ram_fifo #(
    parameter int unsigned WIDTH = 10,
    parameter int unsigned DEPTH = 1024,  // RAM entries, a power of two
    parameter int unsigned PUSH_PORTS = 1,  // 1 or 2
    localparam int unsigned COUNT_W = $clog2(DEPTH + 4)
) (
    input logic clk,
    input logic rst_n,

    input logic [PUSH_PORTS-1:0] push,
    input logic [PUSH_PORTS-1:0][WIDTH-1:0] push_data,

    input logic pop,
    output logic head_valid,
    output logic [WIDTH-1:0] head_data,

    output logic [COUNT_W-1:0] count  // flop buffer, RAM output and RAM together
);

  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned RAM_COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned RAMS = PUSH_PORTS;
  localparam int unsigned RAM_DEPTH = DEPTH / RAMS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAM_SELECT_W = (RAMS > 1) ? 1 : 0;

  // Entries are ordered buffer first, then the RAM output, then the RAM
  logic [1:0][WIDTH-1:0] buffer_data;  // entry 0 is the head
  logic [1:0] held;  // entries in the flop buffer
  logic out_valid;  // the RAM output holds an entry not yet in the buffer
  logic [RAMS-1:0] out_select;  // RAM whose output holds that entry
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic [RAM_COUNT_W-1:0] ram_count;  // written and not yet read

  logic [1:0] push_total;
  logic [WIDTH-1:0] first_data;
  logic [WIDTH-1:0] second_data;
  logic [1:0] kept;
  logic [1:0] room;
  logic out_move;
  logic [1:0] bypass_count;
  logic [1:0] ram_writes;
  logic ram_read;
  logic [WIDTH-1:0] ram_out;
  logic [1:0][WIDTH-1:0] buffer_next;
  logic [1:0] held_next;

  logic [RAMS-1:0] ram_read_enable;
  logic [RAMS-1:0][RAM_ADDR_W-1:0] ram_read_address;
  logic [RAMS-1:0][WIDTH-1:0] ram_read_data;
  logic [RAMS-1:0] ram_write_enable;
  logic [RAMS-1:0][RAM_ADDR_W-1:0] ram_write_address;
  logic [RAMS-1:0][WIDTH-1:0] ram_write_data;

  function automatic logic [RAMS-1:0] ram_of(logic position_lsb);
    logic [RAMS-1:0] selected;
    selected = '0;
    selected[(RAMS>1)?int'(position_lsb) : 0] = 1'b1;
    return selected;
  endfunction

  function automatic logic [RAM_ADDR_W-1:0] address_of(logic [POINTER_W-1:0] position);
    return RAM_ADDR_W'(position >> RAM_SELECT_W);
  endfunction

  assign head_valid = (held != '0);
  assign head_data  = buffer_data[0];

  // PUSH ORDER
  // The first push port goes first when both push in one cycle.
  always_comb begin
    push_total = '0;
    for (int unsigned port = 0; port < PUSH_PORTS; port++) begin
      push_total = push_total + 2'(push[port]);
    end
    first_data  = push[0] ? push_data[0] : push_data[PUSH_PORTS-1];
    second_data = push_data[PUSH_PORTS-1];
  end

  // FLOP BUFFER REFILL
  // The RAM output moves into the buffer first. Pushes skip the RAM only while it and its output
  // are empty, so a push into a short FIFO is at the head one cycle later.
  always_comb begin
    kept = held - 2'(pop && head_valid);
    room = 2'd2 - kept;
    out_move = out_valid && (room != '0);
    bypass_count = '0;
    if (ram_count == '0 && (!out_valid || out_move)) begin
      bypass_count = (push_total < room - 2'(out_move)) ? push_total : room - 2'(out_move);
    end
    ram_writes = push_total - bypass_count;
    ram_read   = (ram_count != '0) && (!out_valid || out_move);
  end

  always_comb begin
    logic [1:0] filled;
    buffer_next = buffer_data;
    filled = '0;
    if (pop) begin
      buffer_next[0] = buffer_data[1];
      filled = kept;
    end else begin
      filled = held;
    end
    if (out_move) begin
      buffer_next[filled[0]] = ram_out;
      filled = filled + 1'b1;
    end
    if (bypass_count != '0) begin
      buffer_next[filled[0]] = first_data;
      filled = filled + 1'b1;
    end
    if (bypass_count == 2'd2) begin
      buffer_next[filled[0]] = second_data;
      filled = filled + 1'b1;
    end
    held_next = filled;
  end

  always_comb begin
    ram_out = '0;
    for (int unsigned ram = 0; ram < RAMS; ram++) begin
      if (out_select[ram]) begin
        ram_out = ram_read_data[ram];
      end
    end
  end

  // RAM PORTS
  // Entries take consecutive positions, so two pushes in a cycle always land in different RAMs.
  always_comb begin
    logic [POINTER_W-1:0] next_position;
    logic [RAMS-1:0] first_ram;
    logic [RAMS-1:0] second_ram;
    logic [RAMS-1:0] read_ram;

    read_ram = ram_of(read_pointer[0]);
    next_position = write_pointer + 1'b1;
    first_ram = ram_of(write_pointer[0]);
    second_ram = ram_of(next_position[0]);
    for (int unsigned ram = 0; ram < RAMS; ram++) begin
      ram_read_enable[ram]  = ram_read && read_ram[ram];
      ram_read_address[ram] = address_of(read_pointer);
      if (first_ram[ram]) begin
        ram_write_enable[ram] = (ram_writes != '0);
        ram_write_address[ram] = address_of(write_pointer);
        ram_write_data[ram] = (bypass_count != '0) ? second_data : first_data;
      end else begin
        ram_write_enable[ram] = (ram_writes == 2'd2) && second_ram[ram];
        ram_write_address[ram] = address_of(next_position);
        ram_write_data[ram] = second_data;
      end
    end
  end

  for (genvar ram = 0; ram < RAMS; ram++) begin : g_ram
    mlw_sram_2p #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(WIDTH)
    ) u_sram (
        .clk          (clk),
        .read_enable  (ram_read_enable[ram]),
        .read_address (ram_read_address[ram]),
        .read_data    (ram_read_data[ram]),
        .write_enable (ram_write_enable[ram]),
        .write_address(ram_write_address[ram]),
        .write_data   (ram_write_data[ram])
    );
  end

  // POINTERS AND COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
    end else if (ram_writes != '0) begin
      write_pointer <= write_pointer + POINTER_W'(ram_writes);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer <= '0;
    end else if (ram_read) begin
      read_pointer <= read_pointer + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count <= '0;
    end else if (ram_read || (ram_writes != '0)) begin
      ram_count <= ram_count + RAM_COUNT_W'(ram_writes) - RAM_COUNT_W'(ram_read);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push_total != '0 || pop) begin
      count <= count + COUNT_W'(push_total) - COUNT_W'(pop && head_valid);
    end
  end

  // RAM OUTPUT STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (ram_read || out_move) begin
      out_valid <= ram_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_select <= '0;
    end else if (ram_read) begin
      out_select <= ram_of(read_pointer[0]);
    end
  end

  // FLOP BUFFER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else if (pop || out_move || bypass_count != '0) begin
      held <= held_next;
    end
  end

  always_ff @(posedge clk) begin
    if (pop || out_move || bypass_count != '0) begin
      buffer_data <= buffer_next;
    end
  end

endmodule
