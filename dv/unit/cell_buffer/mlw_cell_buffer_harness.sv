// Cell buffer of one size driven by random traffic and checked against a model of cells.
module mlw_cell_buffer_harness
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 4096
) (
    input logic clk
);

  localparam int unsigned BANK_DEPTH = NUM_CELLS / NUM_BANKS;
  localparam int unsigned INPUTS = 16;  // frames being written at once
  localparam int unsigned OUTPUTS = 4;  // frame copies being read at once
  localparam int unsigned RECLAIM_SLACK = 8;  // chain arrival to its first cell free, with margin
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned FOREVER_COPIES = 32'h7fff_ffff;

  // Lint misses class members read through handles and flags plain integer indices. The class
  // belongs to this file only.
  // verilator lint_off DECLFILENAME
  // verilator lint_off UNUSEDSIGNAL
  class tb_frame;
    int unsigned cells[$];
    int unsigned target;  // cells the frame will have
    int unsigned copies;  // copies still to be read
  endclass
  // verilator lint_on DECLFILENAME

  // DEVICE UNDER TEST
  // The bound checkers sample the reset on the clock
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET
  logic buffer_ingress_ready_s1;
  cell_id_t buffer_ingress_cell_s1;
  logic ingress_buffer_write_s1;
  cell_data_t ingress_buffer_data_s1;
  logic ingress_buffer_link_s1;
  cell_id_t ingress_buffer_link_cell_s1;
  logic ingress_buffer_chain_valid_s1;
  chain_t ingress_buffer_chain_s1;
  logic queue_buffer_chain_valid;
  chain_t queue_buffer_chain;
  logic buffer_queue_chain_pause;
  logic egress_buffer_read_valid;
  cell_id_t egress_buffer_read_cell;
  cell_data_t buffer_egress_data;
  cell_id_t buffer_egress_link;
  logic buffer_egress_avoid_valid;
  bank_id_t buffer_egress_avoid_bank;
  count_t buffer_free_cells;

  mlw_cell_buffer #(
      .NUM_CELLS(NUM_CELLS)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .buffer_ingress_ready_s1      (buffer_ingress_ready_s1),
      .buffer_ingress_cell_s1       (buffer_ingress_cell_s1),
      .ingress_buffer_write_s1      (ingress_buffer_write_s1),
      .ingress_buffer_data_s1       (ingress_buffer_data_s1),
      .ingress_buffer_link_s1       (ingress_buffer_link_s1),
      .ingress_buffer_link_cell_s1  (ingress_buffer_link_cell_s1),
      .ingress_buffer_chain_valid_s1(ingress_buffer_chain_valid_s1),
      .ingress_buffer_chain_s1      (ingress_buffer_chain_s1),
      .queue_buffer_chain_valid     (queue_buffer_chain_valid),
      .queue_buffer_chain           (queue_buffer_chain),
      .buffer_queue_chain_pause     (buffer_queue_chain_pause),
      .egress_buffer_read_valid     (egress_buffer_read_valid),
      .egress_buffer_read_cell      (egress_buffer_read_cell),
      .buffer_egress_data           (buffer_egress_data),
      .buffer_egress_link           (buffer_egress_link),
      .buffer_egress_avoid_valid    (buffer_egress_avoid_valid),
      .buffer_egress_avoid_bank     (buffer_egress_avoid_bank),
      .buffer_free_cells            (buffer_free_cells)
  );

  // TEST STATE
  string test_name;
  string mode;
  bit active;
  int unsigned cycle;
  int unsigned writes;
  int unsigned reads;
  int unsigned chains;
  int unsigned double_chain_cycles;
  int unsigned avoid_cycles;
  int unsigned wait_cycles;
  bit pause_seen;

  // CELL MODEL
  bit owned[NUM_CELLS];  // written and not yet released
  cell_data_t stored[NUM_CELLS];
  int link_of[NUM_CELLS];  // next cell of the frame, -1 for none
  int unsigned model_free;
  int unsigned bank_free_model[NUM_BANKS];  // counts a released cell at once
  int unsigned reclaim_deadline;  // by then the walker has returned every released cell
  int unsigned tie_pointer;

  // TRAFFIC MODEL
  tb_frame writing[INPUTS];
  tb_frame queued[$];
  tb_frame reading[OUTPUTS];
  int unsigned read_position[OUTPUTS];
  tb_frame release_queue[$];

  // EXPECTED OUTPUTS
  bit read_seen;
  bit data_seen;
  cell_data_t expected_data;
  bit data_next_valid;  // read made in the last cycle, its data due in the next
  cell_data_t data_next;
  bit read_now;
  cell_data_t data_now;
  bit expected_link_valid;
  int unsigned expected_link;
  bit expected_avoid_known;
  bit expected_avoid;
  bank_id_t expected_avoid_bank;
  bit avoid_seen;
  bank_id_t avoid_seen_bank;
  bit settled;

  // KNOBS, in percent per cycle
  int unsigned write_percent;
  int unsigned read_percent;
  int unsigned release_percent;
  int unsigned pushout_percent;
  int unsigned drop_percent;
  int unsigned start_percent;
  int unsigned max_frame_cells;
  int unsigned max_copies;
  int unsigned active_inputs;

  // RESULT
  task automatic fail(string reason);
    $display("RESULT %s FAIL %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  function automatic int unsigned checker_failures();
    int unsigned total;
    total = u_dut.u_checker.failures + u_dut.u_chain_fifo.u_checker.failures;
    total += u_dut.g_bank[0].u_free_list.u_fifo.u_checker.failures;
    total += u_dut.g_bank[1].u_free_list.u_fifo.u_checker.failures;
    total += u_dut.g_bank[2].u_free_list.u_fifo.u_checker.failures;
    total += u_dut.g_bank[3].u_free_list.u_fifo.u_checker.failures;
    return total;
  endfunction

  function automatic int unsigned pick(int unsigned limit);
    return (limit == 0) ? 0 : $urandom_range(limit - 1, 0);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic int unsigned bank_of(int unsigned cell_number);
    return cell_number % NUM_BANKS;
  endfunction

  function automatic cell_data_t random_data();
    cell_data_t data;
    for (int unsigned word = 0; word < CELL_BITS / 32; word++) begin
      data[word*32+:32] = $urandom();
    end
    return data;
  endfunction

  // MODEL UPDATES
  task automatic reset_model();
    for (int unsigned cell_number = 0; cell_number < NUM_CELLS; cell_number++) begin
      owned[cell_number]   = 1'b0;
      link_of[cell_number] = -1;
    end
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      bank_free_model[bank] = BANK_DEPTH;
    end
    for (int unsigned input_index = 0; input_index < INPUTS; input_index++) begin
      writing[input_index] = null;
    end
    for (int unsigned output_index = 0; output_index < OUTPUTS; output_index++) begin
      reading[output_index] = null;
    end
    queued.delete();
    release_queue.delete();
    model_free = NUM_CELLS;
    reclaim_deadline = 0;
    tie_pointer = 0;
    read_seen = 1'b0;
    data_seen = 1'b0;
    data_next_valid = 1'b0;
    read_now = 1'b0;
    expected_avoid_known = 1'b1;
    expected_avoid = 1'b0;
    avoid_seen = 1'b0;
  endtask

  task automatic release_cells(tb_frame frame);
    foreach (frame.cells[position]) begin
      int unsigned cell_number;
      cell_number = frame.cells[position];
      if (!owned[cell_number]) begin
        fail($sformatf("model released cell %0d twice", cell_number));
      end
      owned[cell_number] = 1'b0;
      bank_free_model[bank_of(cell_number)]++;
    end
    model_free += frame.cells.size();
    if (reclaim_deadline < cycle + RECLAIM_SLACK) begin
      reclaim_deadline = cycle + RECLAIM_SLACK;
    end
    reclaim_deadline += frame.cells.size();
    chains++;
  endtask

  function automatic chain_t chain_of(tb_frame frame);
    chain_t chain;
    chain.head  = cell_id_t'(frame.cells[0]);
    chain.tail  = cell_id_t'(frame.cells[frame.cells.size()-1]);
    chain.cells = frame_cells_t'(frame.cells.size());
    return chain;
  endfunction

  // CYCLE START
  // Outputs of the previous cycle are checked, then the read of this cycle is presented.
  task automatic clear_inputs();
    ingress_buffer_write_s1 = 1'b0;
    ingress_buffer_link_s1 = 1'b0;
    ingress_buffer_link_cell_s1 = '0;
    ingress_buffer_chain_valid_s1 = 1'b0;
    ingress_buffer_chain_s1 = '0;
    queue_buffer_chain_valid = 1'b0;
    queue_buffer_chain = '0;
    egress_buffer_read_valid = 1'b0;
    egress_buffer_read_cell = '0;
  endtask

  task automatic check_outputs();
    if (checker_failures() != 0) begin
      fail($sformatf("%0d bound checker failures", checker_failures()));
    end
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog");
    end
    if (32'(buffer_free_cells) != model_free) begin
      fail($sformatf("free cells %0d, model %0d", buffer_free_cells, model_free));
    end
    if (data_seen && buffer_egress_data !== expected_data) begin
      fail("read data differs from the data written");
    end
    if (read_seen) begin
      if (expected_link_valid && 32'(buffer_egress_link) != expected_link) begin
        fail($sformatf("link %0d, model %0d", buffer_egress_link, expected_link));
      end
    end
    if (expected_avoid_known) begin
      if (buffer_egress_avoid_valid != expected_avoid ||
          (expected_avoid && buffer_egress_avoid_bank != expected_avoid_bank)) begin
        fail($sformatf(
             "avoid %b bank %0d, model %b bank %0d",
             buffer_egress_avoid_valid,
             buffer_egress_avoid_bank,
             expected_avoid,
             expected_avoid_bank
             ));
      end
    end
    if (buffer_egress_avoid_valid) begin
      avoid_cycles++;
    end
    if (buffer_queue_chain_pause) begin
      pause_seen = 1'b1;
    end
  endtask

  task automatic present_read(int unsigned cell_number);
    egress_buffer_read_valid = 1'b1;
    egress_buffer_read_cell = cell_id_t'(cell_number);
    read_seen = 1'b1;
    read_now = 1'b1;
    data_now = stored[cell_number];
    expected_link_valid = (link_of[cell_number] >= 0);
    expected_link = expected_link_valid ? 32'(link_of[cell_number]) : 0;
    reads++;
  endtask

  function automatic bit bank_allowed(int unsigned cell_number);
    return !(avoid_seen && bank_id_t'(bank_of(cell_number)) == avoid_seen_bank);
  endfunction

  // Egress model: copies are read cell by cell, and the last cell of the last copy releases it
  task automatic choose_read();
    int unsigned choices[$];
    int unsigned output_index;

    if (!chance(read_percent)) begin
      return;
    end
    for (int unsigned index = 0; index < OUTPUTS; index++) begin
      if (reading[index] == null && queued.size() != 0) begin
        int unsigned position;
        position = pick(queued.size());
        reading[index] = queued[position];
        queued.delete(position);
        read_position[index] = 0;
      end
      if (reading[index] != null && bank_allowed(reading[index].cells[read_position[index]])) begin
        choices.push_back(index);
      end
    end
    if (choices.size() == 0) begin
      return;
    end
    output_index = choices[pick(choices.size())];
    present_read(reading[output_index].cells[read_position[output_index]]);
    read_position[output_index]++;
    if (read_position[output_index] == reading[output_index].cells.size()) begin
      reading[output_index].copies--;
      if (reading[output_index].copies == 0) begin
        release_queue.push_back(reading[output_index]);
      end else begin
        queued.push_back(reading[output_index]);
      end
      reading[output_index] = null;
    end
  endtask

  // ALLOCATOR MODEL
  // Exact once every released cell is back in its bank. Until then only ownership is checked.
  task automatic check_allocation();
    int unsigned read_bank;
    bit read_busy;

    read_busy = egress_buffer_read_valid;
    read_bank = bank_of(32'(egress_buffer_read_cell));
    settled   = (cycle > reclaim_deadline);
    if (settled) begin
      int unsigned most;
      int unsigned expected_bank;
      bit found;

      most = 0;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (!(read_busy && bank == read_bank) && bank_free_model[bank] > most) begin
          most = bank_free_model[bank];
        end
      end
      found = 1'b0;
      expected_bank = 0;
      for (int unsigned offset = 0; offset < NUM_BANKS; offset++) begin
        int unsigned bank;
        bank = (tie_pointer + offset) % NUM_BANKS;
        if (!found && most != 0 && !(read_busy && bank == read_bank) &&
            bank_free_model[bank] == most) begin
          found = 1'b1;
          expected_bank = bank;
        end
      end
      if (buffer_ingress_ready_s1 != found) begin
        fail($sformatf("ready %b, model %b", buffer_ingress_ready_s1, found));
      end
      if (found && bank_of(32'(buffer_ingress_cell_s1)) != expected_bank) begin
        fail($sformatf(
             "write bank %0d, model %0d", bank_of(32'(buffer_ingress_cell_s1)), expected_bank));
      end
      expected_avoid_known = 1'b1;
      expected_avoid = !found && read_busy && bank_free_model[read_bank] != 0;
      expected_avoid_bank = bank_id_t'(read_bank);
    end else begin
      expected_avoid_known = 1'b0;
    end
    if (buffer_ingress_ready_s1) begin
      int unsigned cell_number;
      cell_number = 32'(buffer_ingress_cell_s1);
      if (cell_number >= NUM_CELLS) begin
        fail($sformatf("cell %0d out of range", cell_number));
      end
      if (owned[cell_number]) begin
        fail($sformatf("cell %0d offered while owned", cell_number));
      end
      if (read_busy && bank_of(cell_number) == read_bank) begin
        fail("cell offered in the read bank");
      end
    end
  endtask

  // WRITE SLOT
  task automatic write_cell(int unsigned input_index);
    tb_frame frame;
    int unsigned cell_number;
    int unsigned bank;

    frame = writing[input_index];
    cell_number = 32'(buffer_ingress_cell_s1);
    bank = bank_of(cell_number);
    ingress_buffer_write_s1 = 1'b1;
    ingress_buffer_data_s1 = random_data();
    ingress_buffer_link_s1 = (frame.cells.size() != 0);
    ingress_buffer_link_cell_s1 = ingress_buffer_link_s1 ?
        cell_id_t'(frame.cells[frame.cells.size()-1]) : cell_id_t'(pick(NUM_CELLS));
    if (ingress_buffer_link_s1) begin
      link_of[frame.cells[frame.cells.size()-1]] = int'(cell_number);
    end
    owned[cell_number]   = 1'b1;
    stored[cell_number]  = ingress_buffer_data_s1;
    link_of[cell_number] = -1;
    frame.cells.push_back(cell_number);
    model_free--;
    bank_free_model[bank]--;
    tie_pointer = (bank + 1) % NUM_BANKS;
    writes++;
    if (frame.cells.size() == frame.target) begin
      queued.push_back(frame);
      writing[input_index] = null;
    end
  endtask

  task automatic drop_frame(int unsigned input_index);
    ingress_buffer_chain_valid_s1 = 1'b1;
    ingress_buffer_chain_s1 = chain_of(writing[input_index]);
    release_cells(writing[input_index]);
    writing[input_index] = null;
  endtask

  task automatic start_frame(int unsigned input_index, int unsigned target, int unsigned copies);
    writing[input_index] = new();
    writing[input_index].target = target;
    writing[input_index].copies = copies;
  endtask

  // The slot writes, drops or waits. A cell that finds ready low waits and changes nothing.
  task automatic slot_action();
    int unsigned candidates[$];
    int unsigned droppable[$];
    int unsigned input_index;

    for (int unsigned index = 0; index < active_inputs; index++) begin
      if (writing[index] != null) begin
        candidates.push_back(index);
        if (writing[index].cells.size() != 0) begin
          droppable.push_back(index);
        end
      end
    end
    if (droppable.size() != 0 && chance(drop_percent)) begin
      drop_frame(droppable[pick(droppable.size())]);
      return;
    end
    if (candidates.size() == 0 || !chance(write_percent)) begin
      return;
    end
    input_index = candidates[pick(candidates.size())];
    if (buffer_ingress_ready_s1) begin
      write_cell(input_index);
    end else begin
      wait_cycles++;
    end
  endtask

  // QUEUE MANAGER PORT
  // Releases from the egress go first and never wait. Pushouts stop while the pause is up.
  task automatic send_queue_chain(tb_frame frame);
    queue_buffer_chain_valid = 1'b1;
    queue_buffer_chain = chain_of(frame);
    release_cells(frame);
  endtask

  task automatic queue_action();
    if (release_queue.size() != 0) begin
      if (chance(release_percent)) begin
        send_queue_chain(release_queue.pop_front());
      end
    end else if (!buffer_queue_chain_pause && queued.size() != 0 && chance(pushout_percent)) begin
      int unsigned position;
      position = pick(queued.size());
      send_queue_chain(queued[position]);
      queued.delete(position);
    end
  endtask

  task automatic start_frames();
    for (int unsigned index = 0; index < active_inputs; index++) begin
      if (writing[index] == null && chance(start_percent)) begin
        start_frame(index, 1 + pick(max_frame_cells), 1 + pick(max_copies));
      end
    end
  endtask

  // CYCLE FRAME
  task automatic begin_cycle();
    clear_inputs();
    check_outputs();
  endtask

  task automatic settle_and_check();
    #1;
    check_allocation();
  endtask

  task automatic end_cycle();
    if (ingress_buffer_chain_valid_s1 && queue_buffer_chain_valid) begin
      double_chain_cycles++;
    end
    avoid_seen = buffer_egress_avoid_valid;
    avoid_seen_bank = buffer_egress_avoid_bank;

    // READ DATA PIPELINE
    // The link shows in the cycle after a read and the data one cycle later.
    if (data_next_valid) begin
      data_seen = 1'b1;
      expected_data = data_next;
    end
    data_next_valid = read_now;
    data_next = data_now;
    read_now = 1'b0;
    cycle++;
    @(negedge clk);
  endtask

  task automatic random_cycle();
    begin_cycle();
    choose_read();
    settle_and_check();
    queue_action();
    slot_action();
    start_frames();
    if (ingress_buffer_chain_valid_s1 && ingress_buffer_write_s1) begin
      fail("testbench wrote and dropped in one cycle");
    end
    end_cycle();
  endtask

  task automatic idle_cycle();
    begin_cycle();
    settle_and_check();
    end_cycle();
  endtask

  task automatic apply_reset(int unsigned hold_cycles);
    clear_inputs();
    rst_n = 1'b0;
    repeat (hold_cycles) begin
      cycle++;
      @(negedge clk);
    end
    rst_n = 1'b1;
    reset_model();
  endtask

  task automatic draw_knobs();
    int unsigned frame_limit;
    frame_limit = (NUM_CELLS >= 1024) ? MAX_FRAME_CELLS : 6;
    write_percent = 30 + pick(71);
    read_percent = pick(4) * 33;
    release_percent = 20 + pick(81);
    pushout_percent = (model_free < NUM_CELLS / 8) ? 30 : pick(3) * 5;
    drop_percent = pick(4);
    start_percent = 5 + pick(60);
    max_frame_cells = 1 + pick(frame_limit);
    max_copies = 1 + pick(3);
    active_inputs = 1 + pick((NUM_CELLS >= 1024) ? INPUTS : 4);
    if (chance(30)) begin
      write_percent = 100;
      start_percent = 100;
      read_percent = 0;
      pushout_percent = 0;
    end
  endtask

  // DRAIN AND REFILL
  // Everything is released and the walker given time. Then every cell must be handed out once
  // more, with no reads, and the buffer must be full after exactly NUM_CELLS writes.
  task automatic drain();
    start_percent = 0;
    drop_percent = 100;
    pushout_percent = 100;
    release_percent = 100;
    read_percent = 100;
    while (queued.size() != 0 || release_queue.size() != 0 ||
           writing_count() != 0 || reading_count() != 0) begin
      random_cycle();
    end
    while (cycle <= reclaim_deadline + 1) begin
      idle_cycle();
    end
    if (model_free != NUM_CELLS) begin
      fail("model lost cells");
    end
  endtask

  function automatic int unsigned writing_count();
    int unsigned total;
    total = 0;
    for (int unsigned index = 0; index < INPUTS; index++) begin
      total += (writing[index] != null) ? 1 : 0;
    end
    return total;
  endfunction

  function automatic int unsigned reading_count();
    int unsigned total;
    total = 0;
    for (int unsigned index = 0; index < OUTPUTS; index++) begin
      total += (reading[index] != null) ? 1 : 0;
    end
    return total;
  endfunction

  task automatic fill_single_cells(int unsigned copies);
    int unsigned start_writes;
    start_writes = writes;
    while (model_free != 0) begin
      begin_cycle();
      settle_and_check();
      if (writing[0] == null) begin
        start_frame(0, 1, copies);
      end
      if (!buffer_ingress_ready_s1) begin
        fail("buffer not ready with free cells left");
      end
      write_cell(0);
      end_cycle();
    end
    idle_cycle();
    if (buffer_ingress_ready_s1) begin
      fail("buffer ready with every cell written");
    end
    if (writes - start_writes > NUM_CELLS) begin
      fail("more writes than cells");
    end
  endtask

  task automatic refill_check();
    fill_single_cells(1);
    foreach (queued[position]) begin
      release_queue.push_back(queued[position]);
    end
    queued.delete();
    drain();
  endtask

  // TESTS
  task automatic run_random();
    int unsigned phase_cycles;
    phase_cycles = (NUM_CELLS >= 1024) ? 60_000 : 15_000;
    draw_knobs();
    repeat (2) begin
      for (int unsigned step = 0; step < phase_cycles; step++) begin
        if (step % ((NUM_CELLS >= 1024) ? NUM_CELLS : 256) == 0) begin
          draw_knobs();
        end
        random_cycle();
      end
      // Reset under traffic, then a write in the first cycle after it
      apply_reset(2 + pick(3));
      write_percent = 100;
      start_percent = 100;
      start_frames();
      random_cycle();
      if (!ingress_buffer_write_s1) begin
        fail("no write in the first cycle after reset");
      end
    end
    drain();
    refill_check();
  endtask

  task automatic run_rate();
    int unsigned window;
    int unsigned window_writes;
    int unsigned window_reads;
    int unsigned frame_limit;

    window = 20_000;
    frame_limit = (NUM_CELLS >= 1024) ? MAX_FRAME_CELLS : 4;
    write_percent = 100;
    start_percent = 100;
    release_percent = 100;
    pushout_percent = 0;
    drop_percent = 0;
    max_frame_cells = frame_limit;
    max_copies = 1;
    active_inputs = (NUM_CELLS >= 1024) ? INPUTS : 2;
    // The small buffer keeps three quarters of its cells free because the reclaim pipeline
    // holds up to about ten of them at this rate.
    read_percent = 0;
    while (model_free > ((NUM_CELLS >= 1024) ? NUM_CELLS / 2 : NUM_CELLS * 3 / 4)) begin
      random_cycle();
    end
    read_percent = 100;
    repeat (1000) begin
      random_cycle();
    end
    window_writes = writes;
    window_reads  = reads;
    repeat (window) begin
      random_cycle();
    end
    window_writes = writes - window_writes;
    window_reads  = reads - window_reads;
    $display("%s: %0d writes and %0d reads in %0d cycles", test_name, window_writes, window_reads,
             window);
    if (window_writes != window || window_reads != window) begin
      fail($sformatf("%0d writes and %0d reads in %0d cycles", window_writes, window_reads, window
           ));
    end
    drain();
  endtask

  // Every free cell sits in one bank and the reader keeps reading that bank
  task automatic run_scarce();
    read_percent = 0;
    fill_single_cells(FOREVER_COPIES);
    for (int unsigned round = 0; round < 24; round++) begin
      int unsigned bank;
      int unsigned spare_bank;
      int unsigned freed;
      int unsigned waited;
      bit written;

      bank = round % NUM_BANKS;
      spare_bank = (round >= 12) ? (bank + 1 + pick(NUM_BANKS - 1)) % NUM_BANKS : bank;
      freed = 0;
      for (int unsigned position = 0; position < queued.size() && freed < 2; position++) begin
        int unsigned cell_number;
        cell_number = queued[position].cells[0];
        if (bank_of(
                cell_number
            ) == bank || (freed == 1 && bank_of(
                cell_number
            ) == spare_bank)) begin
          begin_cycle();
          settle_and_check();
          send_queue_chain(queued[position]);
          queued.delete(position);
          end_cycle();
          freed++;
          if (spare_bank == bank) begin
            break;
          end
        end
      end
      while (cycle <= reclaim_deadline + 1) begin
        idle_cycle();
      end

      written = 1'b0;
      waited  = 0;
      while (!written) begin
        int unsigned choices[$];
        begin_cycle();
        foreach (queued[position]) begin
          int unsigned cell_number;
          cell_number = queued[position].cells[0];
          if (bank_allowed(cell_number) && (bank_of(cell_number) == bank || avoid_seen)) begin
            choices.push_back(cell_number);
          end
        end
        if (choices.size() != 0) begin
          present_read(choices[pick(choices.size())]);
        end
        settle_and_check();
        if (writing[0] == null) begin
          start_frame(0, 1, FOREVER_COPIES);
        end
        if (buffer_ingress_ready_s1) begin
          write_cell(0);
          written = 1'b1;
        end else begin
          waited++;
        end
        end_cycle();
        if (waited > 2) begin
          fail("write starved by reads of the only bank with free cells");
        end
      end
      if (spare_bank != bank && model_free != 0) begin
        while (model_free != 0) begin
          begin_cycle();
          settle_and_check();
          if (writing[0] == null) begin
            start_frame(0, 1, FOREVER_COPIES);
          end
          if (buffer_ingress_ready_s1) begin
            write_cell(0);
          end
          end_cycle();
        end
      end
    end
    if (avoid_cycles == 0) begin
      fail("avoid request never raised");
    end
    foreach (queued[position]) begin
      queued[position].copies = 1;
    end
    drain();
  endtask

  // Single-cell chains arrive two a cycle, from the queue manager and from dropped frames
  task automatic run_burst();
    int unsigned partials;
    read_percent = 0;
    partials = (NUM_CELLS >= 1024) ? INPUTS : NUM_CELLS / 2;
    while (model_free > partials) begin
      begin_cycle();
      settle_and_check();
      if (writing[0] == null) begin
        start_frame(0, 1, 1);
      end
      write_cell(0);
      end_cycle();
    end
    for (int unsigned index = 0; index < partials; index++) begin
      begin_cycle();
      settle_and_check();
      start_frame(index, 2, 1);
      write_cell(index);
      end_cycle();
    end
    while (queued.size() != 0 || writing_count() != 0) begin
      begin_cycle();
      settle_and_check();
      if (queued.size() != 0) begin
        send_queue_chain(queued.pop_front());
      end
      for (int unsigned index = 0; index < INPUTS; index++) begin
        if (writing[index] != null) begin
          drop_frame(index);
          break;
        end
      end
      end_cycle();
    end
    while (cycle <= reclaim_deadline + 1) begin
      idle_cycle();
    end
    $display("%s: chain FIFO pause seen %b", test_name, pause_seen);
    refill_check();
  endtask

  // MAIN
  initial begin
    int unsigned selected_cells;

    rst_n = 1'b0;
    clear_inputs();
    ingress_buffer_data_s1 = '0;
    active = $value$plusargs("cells=%d", selected_cells) && selected_cells == NUM_CELLS;
    if (!$value$plusargs("test=%s", mode)) begin
      mode = "random";
    end
    test_name = $sformatf("cell_buffer_%s_%0d", mode, NUM_CELLS);
    if (active) begin
      cycle = 0;
      writes = 0;
      reads = 0;
      chains = 0;
      double_chain_cycles = 0;
      avoid_cycles = 0;
      wait_cycles = 0;
      pause_seen = 1'b0;
      reset_model();
      write_percent = 100;
      read_percent = 100;
      release_percent = 100;
      pushout_percent = 0;
      drop_percent = 0;
      start_percent = 50;
      max_frame_cells = 4;
      max_copies = 1;
      active_inputs = 1;
      @(negedge clk);
      apply_reset(3);
      case (mode)
        "random": run_random();
        "rate":   run_rate();
        "scarce": run_scarce();
        "burst":  run_burst();
        default:  fail($sformatf("unknown test %s", mode));
      endcase
      if (checker_failures() != 0) begin
        fail($sformatf("%0d bound checker failures", checker_failures()));
      end
      $display("%s: %0d cycles, %0d writes, %0d reads, %0d chains (%0d cycles with two)",
               test_name, cycle, writes, reads, chains, double_chain_cycles);
      $display("%s: %0d cycles with a write waiting, %0d avoid cycles", test_name, wait_cycles,
               avoid_cycles);
      $display("RESULT %s PASS", test_name);
      $finish;
    end
  end

endmodule
