// Unit testbench of the ingress assembler with stream sources, an admission model and a buffer model.
module mlw_ingress_tb;
  import mlw_pkg::*;

  parameter int unsigned NUM_PORTS = 16;
  parameter int unsigned NUM_CLASSES = 8;
  parameter int unsigned NUM_CELLS = 4096;

  localparam int unsigned CLASS_BITS = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;
  localparam int unsigned TUSER_W = CLASS_BITS + NUM_PORTS;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT PORTS
  logic [NUM_PORTS-1:0] s_axis_tvalid;
  logic [NUM_PORTS-1:0] s_axis_tready;
  logic [NUM_PORTS-1:0][BEAT_BITS-1:0] s_axis_tdata;
  logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] s_axis_tkeep;
  logic [NUM_PORTS-1:0] s_axis_tlast;
  logic [NUM_PORTS-1:0][TUSER_W-1:0] s_axis_tuser;
  logic ingress_admission_valid_s0;
  slot_cell_t ingress_admission_cell_s0;
  logic ingress_admission_advance_s0;
  logic ingress_admission_valid_s1;
  slot_cell_t ingress_admission_cell_s1;
  logic ingress_admission_fire_s1;
  logic admission_ingress_write_s1;
  logic admission_ingress_drop_s1;
  port_map_t admission_ingress_copies_s1;
  charge_t admission_ingress_charge_s1;
  logic buffer_ingress_ready_s1;
  cell_id_t buffer_ingress_cell_s1;
  logic ingress_buffer_write_s1;
  cell_data_t ingress_buffer_data_s1;
  logic ingress_buffer_link_s1;
  cell_id_t ingress_buffer_link_cell_s1;
  logic ingress_buffer_chain_valid_s1;
  chain_t ingress_buffer_chain_s1;
  logic ingress_queue_record_valid_s1;
  cell_id_t ingress_queue_record_frame_s1;
  frame_record_t ingress_queue_record_s1;
  logic ingress_replicator_valid_s1;
  replicate_t ingress_replicator_frame_s1;
  logic [NUM_PORTS-1:0] ingress_csr_frame;
  logic [NUM_PORTS-1:0] ingress_csr_error_destination;
  logic [NUM_PORTS-1:0] ingress_csr_error_length;
  logic [NUM_PORTS-1:0] ingress_csr_error_keep;

  mlw_ingress #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_CELLS  (NUM_CELLS)
  ) dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .s_axis_tvalid                (s_axis_tvalid),
      .s_axis_tready                (s_axis_tready),
      .s_axis_tdata                 (s_axis_tdata),
      .s_axis_tkeep                 (s_axis_tkeep),
      .s_axis_tlast                 (s_axis_tlast),
      .s_axis_tuser                 (s_axis_tuser),
      .ingress_admission_valid_s0   (ingress_admission_valid_s0),
      .ingress_admission_cell_s0    (ingress_admission_cell_s0),
      .ingress_admission_advance_s0 (ingress_admission_advance_s0),
      .ingress_admission_valid_s1   (ingress_admission_valid_s1),
      .ingress_admission_cell_s1    (ingress_admission_cell_s1),
      .ingress_admission_fire_s1    (ingress_admission_fire_s1),
      .admission_ingress_write_s1   (admission_ingress_write_s1),
      .admission_ingress_drop_s1    (admission_ingress_drop_s1),
      .admission_ingress_copies_s1  (admission_ingress_copies_s1),
      .admission_ingress_charge_s1  (admission_ingress_charge_s1),
      .buffer_ingress_ready_s1      (buffer_ingress_ready_s1),
      .buffer_ingress_cell_s1       (buffer_ingress_cell_s1),
      .ingress_buffer_write_s1      (ingress_buffer_write_s1),
      .ingress_buffer_data_s1       (ingress_buffer_data_s1),
      .ingress_buffer_link_s1       (ingress_buffer_link_s1),
      .ingress_buffer_link_cell_s1  (ingress_buffer_link_cell_s1),
      .ingress_buffer_chain_valid_s1(ingress_buffer_chain_valid_s1),
      .ingress_buffer_chain_s1      (ingress_buffer_chain_s1),
      .ingress_queue_record_valid_s1(ingress_queue_record_valid_s1),
      .ingress_queue_record_frame_s1(ingress_queue_record_frame_s1),
      .ingress_queue_record_s1      (ingress_queue_record_s1),
      .ingress_replicator_valid_s1  (ingress_replicator_valid_s1),
      .ingress_replicator_frame_s1  (ingress_replicator_frame_s1),
      .ingress_csr_frame            (ingress_csr_frame),
      .ingress_csr_error_destination(ingress_csr_error_destination),
      .ingress_csr_error_length     (ingress_csr_error_length),
      .ingress_csr_error_keep       (ingress_csr_error_keep)
  );

  // TEST KNOBS
  string test_name = "ingress";
  int frames_per_port = 40;
  int gap_percent = 50;
  int error_percent = 0;
  int refuse_percent = 0;
  int drop_percent = 0;
  int ready_percent = 100;
  int resets = 0;
  int min_rate_percent = 0;
  int max_bytes = MAX_FRAME_BYTES;  // largest frame without a length error
  bit finished = 1'b0;

  // FRAME MODEL
  // Frames are built from the stream rules and classified by the error table, beat by beat.
  class frame_c;
    int port;
    int seq;
    logic [BEAT_BITS-1:0] data[$];
    logic [BEAT_BYTES-1:0] keep[$];
    port_map_t destinations;
    class_id_t class_id;
    ingress_error_e error_kind;
    int error_beat;
    int bytes;
    int cells;
    bit recorded;
    bit dropped;
  endclass

  function automatic int keep_bytes(logic [BEAT_BYTES-1:0] keep);
    int total = 0;
    for (int i = 0; i < BEAT_BYTES; i++) total += int'(keep[i]);
    return total;
  endfunction

  function automatic bit keep_is_mask(logic [BEAT_BYTES-1:0] keep);
    for (int n = 1; n <= BEAT_BYTES; n++) begin
      if (keep == BEAT_BYTES'((1 << n) - 1)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void classify(frame_c frame);
    int total = 0;
    frame.error_kind = ERROR_NONE;
    frame.error_beat = -1;
    foreach (frame.keep[beat]) begin
      bit last = (beat == frame.keep.size() - 1);
      total += keep_bytes(frame.keep[beat]);
      if (beat == 0 && frame.destinations == '0) frame.error_kind = ERROR_DESTINATION;
      else if (total > MAX_FRAME_BYTES) frame.error_kind = ERROR_LENGTH;
      else if (!keep_is_mask(frame.keep[beat]) || (!last && frame.keep[beat] != '1))
        frame.error_kind = ERROR_KEEP;
      if (frame.error_kind != ERROR_NONE) begin
        frame.error_beat = beat;
        break;
      end
    end
    frame.bytes = total;
    frame.cells = (total + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  function automatic int pick_length(bit too_long);
    int choice;
    int boundaries[12] = '{1, 8, 63, 64, 65, 128, 511, 512, 513, 2040, 2047, 2048};
    if (too_long) return 2049 + int'($urandom_range(0, 300));
    choice = int'($urandom_range(0, 99));
    if (choice < 20) return int'($urandom_range(1, 72));
    if (choice < 40) return int'($urandom_range(60, 200));
    if (choice < 80) return int'($urandom_range(1, MAX_FRAME_BYTES));
    return boundaries[$urandom_range(0, 11)];
  endfunction

  function automatic frame_c make_frame(int port, int seq);
    frame_c frame = new();
    int length;
    int beats;
    int fault;
    bit errored = (int'($urandom_range(0, 99)) < error_percent);
    frame.port = port;
    frame.seq = seq;
    frame.class_id = class_id_t'($urandom_range(0, NUM_CLASSES - 1));
    frame.destinations = '0;
    while (frame.destinations == '0) begin
      frame.destinations = port_map_t'($urandom()) & port_map_t'((1 << NUM_PORTS) - 1);
    end
    fault  = errored ? int'($urandom_range(0, 4)) : -1;
    length = pick_length(fault == 1 || fault == 4);
    if (fault != 1 && fault != 4 && length > max_bytes) length = int'($urandom_range(1, max_bytes));
    beats = (length + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int beat = 0; beat < beats; beat++) begin
      int left = length - beat * BEAT_BYTES;
      frame.data.push_back({$urandom(), $urandom()});
      frame.keep.push_back(left >= BEAT_BYTES ? '1 : BEAT_BYTES'((1 << left) - 1));
    end
    if (fault == 0) frame.destinations = '0;
    if (fault == 2 || fault == 4) begin
      // a bad tkeep on some beat, possibly the last
      logic [BEAT_BYTES-1:0] bad_keeps[5] = '{8'h00, 8'h0f, 8'h05, 8'hf0, 8'h7e};
      int beat = int'($urandom_range(0, beats - 1));
      frame.keep[beat] = bad_keeps[$urandom_range(0, 4)];
      if (beat == beats - 1 && frame.keep[beat] == 8'h0f) frame.keep[beat] = 8'h00;
    end
    if (fault == 3) begin
      // a short beat inside the frame
      int beat = int'($urandom_range(0, beats - 1));
      if (beat < beats - 1) frame.keep[beat] = 8'h3f;
      else frame.keep[beat] = 8'h00;
    end
    classify(frame);
    return frame;
  endfunction

  // SOURCES
  frame_c current[NUM_PORTS];
  int beat_index[NUM_PORTS];
  int frames_started[NUM_PORTS];
  bit presenting[NUM_PORTS];
  frame_c sent[NUM_PORTS][$];  // frames whose first beat was taken

  // STATISTICS
  int expected_frames[NUM_PORTS];
  int expected_errors[NUM_PORTS][4];
  int seen_frames[NUM_PORTS];
  int seen_errors[NUM_PORTS][4];

  // ADMISSION AND BUFFER MODEL
  bit need_decision = 1'b1;
  bit decide_write;
  port_map_t frame_copies[NUM_PORTS];
  charge_t decided_charge;
  cell_id_t free_cells[$];
  cell_id_t links[cell_id_t];

  // CELL MATCHING
  frame_c open_frame[NUM_PORTS];  // frame whose cells are passing the slot
  int open_cell[NUM_PORTS];
  int next_sent[NUM_PORTS];
  cell_id_t written[NUM_PORTS][$];

  int cycle = 0;
  int fires = 0;
  int window_cycles = 0;  // cycles in which every port still has frames to send
  int window_fires = 0;
  int records = 0;
  int chains = 0;
  int aborts = 0;
  int local_drops = 0;
  int staged_local_drops = 0;  // local drops after the first cell was complete

  task automatic fail(string reason);
    $display("RESULT %s FAIL %s (cycle %0d)", test_name, reason, cycle);
    finished = 1'b1;
    $fatal(1, "%s", reason);
  endtask

  function automatic slot_cell_t expected_cell(frame_c frame, int index);
    slot_cell_t slot_cell = '0;
    bit last = (frame.error_kind == ERROR_NONE) && (index == frame.cells - 1);
    slot_cell.port = port_id_t'(frame.port);
    slot_cell.first = (index == 0);
    slot_cell.last = last;
    slot_cell.error = 1'b0;
    slot_cell.class_id = frame.class_id;
    slot_cell.destinations = frame.destinations;
    slot_cell.fill = last ? cell_fill_t'(frame.bytes - index * CELL_BYTES) : cell_fill_t'(CELL_BYTES);
    return slot_cell;
  endfunction

  function automatic bit cell_matches(frame_c frame, int index, slot_cell_t slot_cell,
                                      cell_data_t data);
    if (slot_cell != expected_cell(frame, index)) return 1'b0;
    for (int slot = 0; slot < BEATS_PER_CELL; slot++) begin
      int beat = index * BEATS_PER_CELL + slot;
      if (beat >= frame.data.size()) break;
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        if (frame.keep[beat][lane] &&
            data[(slot*BEAT_BYTES+lane)*8+:8] !== frame.data[beat][lane*8+:8])
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int max_slot_cells(frame_c frame);
    if (frame.error_kind == ERROR_NONE) return frame.cells;
    return frame.error_beat / BEATS_PER_CELL;
  endfunction

  // An errored frame may have been dropped before any of its cells reached the slot. It surely was
  // when the error shows in its first cell, or when the observed first cell is not its own.
  function automatic bit dropped_locally(frame_c frame, slot_cell_t slot_cell, cell_data_t data);
    if (frame.error_kind == ERROR_NONE) return 1'b0;
    return max_slot_cells(frame) == 0 || !cell_matches(frame, 0, slot_cell, data);
  endfunction

  task automatic check_chain(int port, cell_id_t head, cell_id_t tail, int cells);
    cell_id_t walk = head;
    if (written[port].size() == 0) fail("released chain with no written cell");
    if (head != written[port][0] || tail != written[port][$] || cells != written[port].size())
      fail($sformatf(
           "port %0d chain {%0d, %0d, %0d} expected {%0d, %0d, %0d}",
           port,
           head,
           tail,
           cells,
           written[port][0],
           written[port][$],
           written[port].size()
           ));
    for (int i = 1; i < cells; i++) begin
      if (!links.exists(walk)) fail("chain link missing");
      walk = links[walk];
      if (walk != written[port][i]) fail($sformatf("port %0d link %0d broken", port, i));
    end
    foreach (written[port][i]) free_cells.push_back(written[port][i]);
    written[port].delete();
  endtask

  task automatic close_frame(int port);
    open_frame[port] = null;
    open_cell[port]  = 0;
  endtask

  // One slot slot_cell leaves the slot: match it to its frame and check what the ingress sends.
  task automatic take_fire();
    slot_cell_t slot_cell = ingress_admission_cell_s1;
    int port = int'(slot_cell.port);
    bit write = admission_ingress_write_s1;
    frame_c frame;
    bit expect_chain = 1'b0;
    bit expect_record = 1'b0;

    if (port >= NUM_PORTS) fail("slot cell from a port that does not exist");

    if (slot_cell.error) begin
      frame = open_frame[port];
      if (frame == null) fail($sformatf("port %0d abort cell with no open frame", port));
      if (frame.error_kind == ERROR_NONE)
        fail($sformatf("port %0d abort cell for a good frame", port));
      if (open_cell[port] < 1 || open_cell[port] > max_slot_cells(frame))
        fail($sformatf("port %0d abort after %0d cells", port, open_cell[port]));
      if (slot_cell.first || !slot_cell.last) fail("abort cell flags");
      if (write) fail("abort cell written");
      aborts++;
    end else begin
      if (slot_cell.first) begin
        if (open_frame[port] != null) fail($sformatf("port %0d first cell inside a frame", port));
        while (next_sent[port] < sent[port].size() && dropped_locally(
            sent[port][next_sent[port]], slot_cell, ingress_buffer_data_s1
        )) begin
          local_drops++;
          if (max_slot_cells(sent[port][next_sent[port]]) > 0) staged_local_drops++;
          next_sent[port]++;
        end
        if (next_sent[port] >= sent[port].size())
          fail($sformatf("port %0d first cell of no frame sent", port));
        open_frame[port] = sent[port][next_sent[port]];
        open_cell[port]  = 0;
        next_sent[port]++;
      end
      frame = open_frame[port];
      if (frame == null) fail($sformatf("port %0d later cell with no open frame", port));
      if (open_cell[port] >= max_slot_cells(frame))
        fail($sformatf("port %0d frame %0d has too many cells", port, frame.seq));
      if (!cell_matches(frame, open_cell[port], slot_cell, ingress_buffer_data_s1))
        fail($sformatf(
             "port %0d frame %0d cell %0d does not match: got %p",
             port,
             frame.seq,
             open_cell[port],
             slot_cell
             ));
      open_cell[port]++;
    end

    // buffer write and link
    if (ingress_buffer_write_s1 != write) fail("buffer write does not follow the slot answer");
    if (write) begin
      int found[$] = free_cells.find_first_index(x) with (x == buffer_ingress_cell_s1);
      if (found.size() == 0) fail("cell written that the buffer did not offer");
      free_cells.delete(found[0]);
      if (slot_cell.first) begin
        if (ingress_buffer_link_s1) fail("link written for a first cell");
      end else begin
        if (!ingress_buffer_link_s1) fail("no link written for a later cell");
        if (ingress_buffer_link_cell_s1 != written[port][$])
          fail("link written from the wrong cell");
        links[ingress_buffer_link_cell_s1] = buffer_ingress_cell_s1;
      end
      written[port].push_back(buffer_ingress_cell_s1);
      expect_record = slot_cell.last;
    end else begin
      if (ingress_buffer_link_s1) fail("link written for a dropped cell");
      expect_chain = written[port].size() != 0;
    end

    // partial chain
    if (ingress_buffer_chain_valid_s1 != expect_chain)
      fail(
          $sformatf(
          "port %0d chain valid %0b expected %0b", port, ingress_buffer_chain_valid_s1, expect_chain
          ));
    if (expect_chain) begin
      check_chain(port, ingress_buffer_chain_s1.head, ingress_buffer_chain_s1.tail,
                  int'(ingress_buffer_chain_s1.cells));
      chains++;
    end

    // frame record and replicator hand-off
    if (ingress_queue_record_valid_s1 != expect_record || ingress_replicator_valid_s1 != expect_record)
      fail("frame record or hand-off does not follow a written last cell");
    if (expect_record) begin
      port_map_t copies = frame_copies[port];
      int planned = $countones(copies);
      if (ingress_queue_record_frame_s1 != written[port][0]) fail("record at the wrong frame id");
      if (ingress_queue_record_s1.tail != written[port][$]) fail("record tail");
      if (int'(ingress_queue_record_s1.cells) != frame.cells) fail("record cells");
      if (int'(ingress_queue_record_s1.planned) != planned) fail("record planned copies");
      if (ingress_queue_record_s1.charge != decided_charge) fail("record charge");
      if (ingress_replicator_frame_s1.frame.frame != written[port][0]) fail("hand-off frame id");
      if (int'(ingress_replicator_frame_s1.frame.cells) != frame.cells) fail("hand-off cells");
      if (int'(ingress_replicator_frame_s1.frame.bytes) != frame.bytes)
        fail($sformatf(
             "hand-off bytes %0d expected %0d", ingress_replicator_frame_s1.frame.bytes, frame.bytes
             ));
      if (ingress_replicator_frame_s1.frame.multicast != (planned > 1)) fail("hand-off multicast");
      if (ingress_replicator_frame_s1.class_id != frame.class_id) fail("hand-off class");
      if (ingress_replicator_frame_s1.copies != copies) fail("hand-off copies");
      check_chain(port, written[port][0], written[port][$], written[port].size());
      frame.recorded = 1'b1;
      records++;
      close_frame(port);
    end else if (!write) begin
      if (open_frame[port] != null) open_frame[port].dropped = 1'b1;
      close_frame(port);
    end
  endtask

  // ADMISSION DECISION
  // Decides a new slot slot_cell once. A waiting write may still turn into a drop, as when the
  // pool runs out while the slot_cell waits for a bank.
  task automatic drive_slot_answer();
    slot_cell_t slot_cell = ingress_admission_cell_s1;
    int port = int'(slot_cell.port);
    if (!ingress_admission_valid_s1) begin
      admission_ingress_write_s1 = 1'b0;
      admission_ingress_drop_s1  = 1'b0;
      return;
    end
    if (need_decision) begin
      need_decision = 1'b0;
      if (slot_cell.error) decide_write = 1'b0;
      else if (slot_cell.first) begin
        frame_copies[port] = slot_cell.destinations & port_map_t'($urandom());
        if (frame_copies[port] == '0 && int'($urandom_range(0, 99)) >= refuse_percent)
          frame_copies[port] = slot_cell.destinations & ~(slot_cell.destinations - 1'b1);
        decide_write = frame_copies[port] != '0;
      end else begin
        decide_write = int'($urandom_range(0, 99)) >= drop_percent;
      end
      decided_charge = charge_t'($urandom());
    end else if (decide_write && free_cells.size() == 0) begin
      decide_write = 1'b0;
    end
    admission_ingress_write_s1  = decide_write;
    admission_ingress_drop_s1   = !decide_write;
    admission_ingress_copies_s1 = decide_write ? frame_copies[port] : port_map_t'($urandom());
    admission_ingress_charge_s1 = decided_charge;
  endtask

  task automatic drive_buffer();
    buffer_ingress_ready_s1 = free_cells.size() != 0 && int'($urandom_range(0, 99)) < ready_percent;
    if (free_cells.size() != 0) begin
      buffer_ingress_cell_s1 = free_cells[$urandom_range(0, free_cells.size()-1)];
    end else begin
      buffer_ingress_cell_s1 = cell_id_t'($urandom());
    end
  endtask

  task automatic drive_sources(bit allow);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!presenting[port]) begin
        s_axis_tvalid[port] = 1'b0;
        s_axis_tdata[port]  = {$urandom(), $urandom()};
        s_axis_tkeep[port]  = BEAT_BYTES'($urandom());
        s_axis_tlast[port]  = 1'b0;
        s_axis_tuser[port]  = TUSER_W'($urandom());
        if (allow && current[port] == null && frames_started[port] < frames_per_port) begin
          current[port] = make_frame(port, frames_started[port]);
          beat_index[port] = 0;
          frames_started[port]++;
        end
        if (allow && current[port] != null && int'($urandom_range(0, 99)) >= gap_percent) begin
          frame_c frame = current[port];
          int beat = beat_index[port];
          presenting[port] = 1'b1;
          s_axis_tvalid[port] = 1'b1;
          s_axis_tdata[port] = frame.data[beat];
          s_axis_tkeep[port] = frame.keep[beat];
          s_axis_tlast[port] = (beat == frame.data.size() - 1);
          if (beat == 0) begin
            s_axis_tuser[port] = TUSER_W'({
              frame.class_id[CLASS_BITS-1:0], frame.destinations[NUM_PORTS-1:0]
            });
          end
        end
      end
    end
  endtask

  task automatic sample_sources();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (s_axis_tvalid[port] && s_axis_tready[port]) begin
        frame_c frame = current[port];
        int beat = beat_index[port];
        if (beat == 0) sent[port].push_back(frame);
        if (beat == frame.error_beat) expected_errors[port][int'(frame.error_kind)]++;
        presenting[port] = 1'b0;
        beat_index[port]++;
        if (beat == frame.data.size() - 1) begin
          if (frame.error_kind == ERROR_NONE) expected_frames[port]++;
          current[port] = null;
        end
      end
    end
  endtask

  task automatic sample_statistics();
    for (int port = 0; port < NUM_PORTS; port++) begin
      seen_frames[port] += int'(ingress_csr_frame[port]);
      seen_errors[port][ERROR_DESTINATION] += int'(ingress_csr_error_destination[port]);
      seen_errors[port][ERROR_LENGTH] += int'(ingress_csr_error_length[port]);
      seen_errors[port][ERROR_KEEP] += int'(ingress_csr_error_keep[port]);
      if (seen_frames[port] > expected_frames[port])
        fail($sformatf("port %0d extra frame pulse", port));
      for (int kind = 1; kind < 4; kind++) begin
        if (seen_errors[port][kind] > expected_errors[port][kind])
          fail($sformatf("port %0d extra error pulse of kind %0d", port, kind));
      end
    end
  endtask

  task automatic clear_model();
    for (int port = 0; port < NUM_PORTS; port++) begin
      current[port] = null;
      presenting[port] = 1'b0;
      beat_index[port] = 0;
      sent[port].delete();
      open_frame[port] = null;
      open_cell[port]  = 0;
      next_sent[port]  = 0;
      written[port].delete();
      expected_frames[port] = 0;
      seen_frames[port] = 0;
      for (int kind = 0; kind < 4; kind++) begin
        expected_errors[port][kind] = 0;
        seen_errors[port][kind] = 0;
      end
    end
    free_cells.delete();
    links.delete();
    for (int id = 0; id < NUM_CELLS; id++) free_cells.push_back(cell_id_t'(id));
    need_decision = 1'b1;
  endtask

  // One cycle: drive after the falling edge, then check what the next rising edge will take.
  task automatic run_cycle(bit allow);
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    drive_sources(allow);
    drive_buffer();
    drive_slot_answer();
    #1;
    if (rst_n) begin
      if (all_ports_sending() && cycle > 20) begin
        window_cycles++;
        window_fires += int'(ingress_admission_fire_s1);
      end
      sample_sources();
      sample_statistics();
      if (ingress_admission_fire_s1) begin
        fires++;
        take_fire();
      end else if (ingress_buffer_write_s1 || ingress_buffer_chain_valid_s1 ||
                   ingress_queue_record_valid_s1 || ingress_replicator_valid_s1 ||
                   ingress_buffer_link_s1) begin
        fail("slot output without a fire");
      end
      need_decision = ingress_admission_fire_s1 || !ingress_admission_valid_s1;
    end
  endtask

  // Takes the block through reset and checks tready across the release.
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    s_axis_tvalid = '0;
    clear_model();
    #1;
    if (s_axis_tready != '0) fail("tready high in reset");
    repeat (cycles) begin
      @(negedge clk);
      if (s_axis_tready != '0) fail("tready high in reset");
    end
    rst_n = 1'b1;
    #1;
    if (s_axis_tready != '0) fail("tready high before the release edge");
    @(posedge clk);
    #1;
    if (s_axis_tready != '1) fail("tready low in the first cycle after reset");
  endtask

  function automatic bit all_ports_sending();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (frames_started[port] >= frames_per_port && current[port] == null) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit sources_done();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (frames_started[port] < frames_per_port || current[port] != null) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic final_checks();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (open_frame[port] != null) fail($sformatf("port %0d frame left open", port));
      foreach (sent[port][i]) begin
        frame_c frame = sent[port][i];
        if (frame.error_kind == ERROR_NONE && !frame.recorded && !frame.dropped)
          fail($sformatf("port %0d frame %0d never completed", port, frame.seq));
        if (frame.error_kind != ERROR_NONE && frame.recorded)
          fail($sformatf("port %0d errored frame %0d was recorded", port, frame.seq));
      end
      if (seen_frames[port] != expected_frames[port])
        fail(
            $sformatf(
            "port %0d frame pulses %0d expected %0d", port, seen_frames[port], expected_frames[port]
            ));
      for (int kind = 1; kind < 4; kind++) begin
        if (seen_errors[port][kind] != expected_errors[port][kind])
          fail($sformatf(
               "port %0d error pulses of kind %0d: %0d expected %0d",
               port,
               kind,
               seen_errors[port][kind],
               expected_errors[port][kind]
               ));
      end
    end
    if (free_cells.size() != NUM_CELLS)
      fail($sformatf("%0d cells not returned", NUM_CELLS - free_cells.size()));
  endtask

  initial begin
    int seed;
    int idle;
    int reset_at;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("frames=%d", frames_per_port));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("error=%d", error_percent));
    void'($value$plusargs("refuse=%d", refuse_percent));
    void'($value$plusargs("drop=%d", drop_percent));
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("min_rate=%d", min_rate_percent));
    void'($value$plusargs("max_bytes=%d", max_bytes));
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    s_axis_tvalid = '0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = '0;
    s_axis_tuser = '0;
    admission_ingress_write_s1 = 1'b0;
    admission_ingress_drop_s1 = 1'b0;
    admission_ingress_copies_s1 = '0;
    admission_ingress_charge_s1 = '0;
    buffer_ingress_ready_s1 = 1'b0;
    buffer_ingress_cell_s1 = '0;
    for (int port = 0; port < NUM_PORTS; port++) frames_started[port] = 0;

    // a falling edge at the start, so that flops with random initial state see the reset
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    apply_reset(3);

    // resets under traffic, then a full run that is checked to the end
    for (int round = 0; round < resets; round++) begin
      reset_at = int'($urandom_range(200, 2000));
      repeat (reset_at) run_cycle(1'b1);
      apply_reset(int'($urandom_range(1, 4)));
      for (int port = 0; port < NUM_PORTS; port++) frames_started[port] = 0;
    end

    fires = 0;
    window_cycles = 0;
    window_fires = 0;
    while (!sources_done()) run_cycle(1'b1);
    idle = 0;
    while (idle < 200) begin
      run_cycle(1'b0);
      idle = (ingress_admission_valid_s1 || dut.port_slot_request != '0) ? 0 : idle + 1;
    end
    final_checks();

    $display("%s: %0d cells, %0d records, %0d chains, %0d aborts, %0d local drops (%0d staged)",
             test_name, fires, records, chains, aborts, local_drops, staged_local_drops);
    $display("%s: %0d cells in %0d cycles of full load", test_name, window_fires, window_cycles);
    // the slot must keep up with every port at once, up to one cell per cycle
    if (min_rate_percent > 0 && window_fires * 100 * BEATS_PER_CELL <
        window_cycles * min_rate_percent * ((NUM_PORTS < BEATS_PER_CELL) ? NUM_PORTS : BEATS_PER_CELL))
      fail($sformatf("slot rate %0d/%0d below %0d%%", window_fires, window_cycles, min_rate_percent
           ));
    $display("RESULT %s PASS", test_name);
    finished = 1'b1;
    $finish;
  end

  final begin
    if (!finished) $display("RESULT %s FAIL simulation stopped early", test_name);
  end

endmodule
