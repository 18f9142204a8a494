// Behavioral cell buffer: cell data and links, read timing, avoided bank and copy releases.
module mlw_egress_buffer_model
  import mlw_pkg::*;
  import mlw_egress_tb_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 4096
) (
    input logic clk,
    input logic rst_n,
    input int   avoid_percent,
    input int   forced_bank,  // when not negative, forced after every read of that bank

    // CELL READ
    input logic read_valid,
    input cell_id_t read_cell,
    output cell_data_t data,
    output cell_id_t link,
    output logic avoid_valid,
    output bank_id_t avoid_bank,

    // RELEASES
    input logic release_valid,
    input cell_id_t release_frame,
    input logic pushout_valid,
    input frame_desc_t pushout_frame,

    output int free_cells
);

  cell_data_t cell_data[NUM_CELLS];
  cell_id_t cell_link[NUM_CELLS];
  int cell_owner[NUM_CELLS];
  int unsigned frame_uid[NUM_CELLS];
  int frame_planned[NUM_CELLS];
  int frame_released[NUM_CELLS];
  int frame_cells[NUM_CELLS];
  int frame_tail[NUM_CELLS];
  int unsigned bank_free[NUM_BANKS][$];

  cell_data_t read_data_held;
  logic read_previous;
  logic avoid_valid_previous = 1'b0;
  bank_id_t avoid_bank_previous = '0;
  int errors = 0;
  int reads = 0;
  int avoided_cycles = 0;
  string first_error = "";

  function automatic void model_error(string message);
    if (errors == 0) begin
      first_error = message;
    end
    errors++;
    $display("[%0t] buffer model: %s", $time, message);
  endfunction

  function automatic cell_data_t junk_data();
    return {(CELL_BITS / 32) {$urandom}};
  endfunction

  function automatic void clear_cells();
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_free[b].delete();
    end
    for (int unsigned c = 0; c < NUM_CELLS; c++) begin
      cell_owner[c] = -1;
      cell_link[c]  = cell_id_t'($urandom);
      bank_free[c%NUM_BANKS].push_back(c);
    end
    free_cells = NUM_CELLS;
  endfunction

  initial begin
    clear_cells();
  end

  // Store a frame in random cells of random banks and return its frame id, or -1 when full. The
  // banks can be narrowed to a set, as long as it has free cells.
  function automatic int allocate_frame(int unsigned bytes, int unsigned uid, int copies,
                                        logic [NUM_BANKS-1:0] banks = '1);
    int cells;
    int first;
    int previous;
    cells = int'((bytes + CELL_BYTES - 1) / CELL_BYTES);
    if (free_cells < cells) begin
      return -1;
    end
    first = -1;
    previous = -1;
    for (int k = 0; k < cells; k++) begin
      int unsigned bank;
      int unsigned pick;
      int unsigned cell_number;
      bank = $urandom_range(NUM_BANKS - 1);
      for (int unsigned tries = 0; tries < NUM_BANKS; tries++) begin
        if (banks[bank] && bank_free[bank].size() != 0) begin
          break;
        end
        bank = (bank + 1) % NUM_BANKS;
      end
      while (bank_free[bank].size() == 0) begin
        bank = (bank + 1) % NUM_BANKS;
      end
      pick = $urandom_range(bank_free[bank].size() - 1);
      cell_number = bank_free[bank][pick];
      bank_free[bank].delete(pick);
      for (int unsigned i = 0; i < CELL_BYTES; i++) begin
        cell_data[cell_number][i*8+:8] = payload_byte(uid, k * CELL_BYTES + i);
      end
      cell_link[cell_number] = cell_id_t'($urandom);
      if (previous >= 0) begin
        cell_link[previous] = cell_id_t'(cell_number);
      end else begin
        first = int'(cell_number);
      end
      cell_owner[cell_number] = first;
      previous = int'(cell_number);
    end
    frame_uid[first] = uid;
    frame_planned[first] = copies;
    frame_released[first] = 0;
    frame_cells[first] = cells;
    frame_tail[first] = previous;
    free_cells -= cells;
    return first;
  endfunction

  function automatic void release_copy(int frame, string source);
    if (frame < 0 || frame >= NUM_CELLS || cell_owner[frame] != frame) begin
      model_error($sformatf("%s release of frame %0d that is not stored", source, frame));
      return;
    end
    frame_released[frame]++;
    if (frame_released[frame] > frame_planned[frame]) begin
      model_error($sformatf("frame %0d released more often than it has copies", frame));
    end else if (frame_released[frame] == frame_planned[frame]) begin
      int cell_number;
      cell_number = frame;
      for (int k = 0; k < frame_cells[frame]; k++) begin
        int next;
        next = int'(cell_link[cell_number]);
        cell_owner[cell_number] = -1;
        cell_data[cell_number] = junk_data();
        bank_free[cell_number%NUM_BANKS].push_back(cell_number);
        cell_number = next;
      end
      free_cells += frame_cells[frame];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_cells();
      data <= junk_data();
      link <= '0;
      read_previous <= 1'b0;
      avoid_valid <= 1'b0;
      avoid_bank <= '0;
      avoid_valid_previous = 1'b0;
    end else begin
      // The link word shows in the cycle after the read and the data one cycle later.
      data <= read_previous ? read_data_held : junk_data();
      read_previous <= read_valid;

      // CELL READ
      if (read_valid) begin
        int   owner;
        logic last_cell;
        owner = cell_owner[read_cell];
        reads++;
        if (owner < 0) begin
          model_error($sformatf("read of cell %0d that holds no frame", read_cell));
        end
        if (avoid_valid_previous && cell_bank(read_cell) == avoid_bank_previous) begin
          model_error($sformatf(
                      "read of cell %0d in avoided bank %0d", read_cell, avoid_bank_previous));
        end
        read_data_held <= cell_data[read_cell];
        link <= cell_link[read_cell];
        last_cell = (owner >= 0) && (frame_tail[owner] == int'(read_cell));
        if (release_valid != last_cell) begin
          model_error($sformatf(
                      "release %0b at read of cell %0d, last cell_number %0b",
                      release_valid,
                      read_cell,
                      last_cell
                      ));
        end else if (release_valid) begin
          if (int'(release_frame) != owner) begin
            model_error($sformatf(
                        "release names frame %0d, read cell belongs to %0d", release_frame, owner));
          end else begin
            release_copy(owner, "egress");
          end
        end
      end else begin
        link <= cell_id_t'($urandom);
        if (release_valid) begin
          model_error("release without a cell read");
        end
      end

      if (pushout_valid) begin
        release_copy(int'(pushout_frame.frame), "pushout");
      end

      // AVOIDED BANK
      if (avoid_valid) begin
        avoided_cycles++;
      end
      avoid_valid_previous = avoid_valid;
      avoid_bank_previous  = avoid_bank;
      // A forced bank follows the writer's rule with every ready free cell in that bank: each
      // read of the bank takes it away from the reader in the next cycle.
      if (forced_bank >= 0) begin
        avoid_valid <= read_valid && (cell_bank(read_cell) == bank_id_t'(forced_bank));
        avoid_bank  <= bank_id_t'(forced_bank);
      end else begin
        avoid_valid <= ($urandom_range(99) < avoid_percent);
        avoid_bank  <= bank_id_t'($urandom);
      end
    end
  end

endmodule
