// Ingress port: packs one stream into two staging cells and checks each frame for errors.
module mlw_ingress_port
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned PORT_INDEX = 0,
    localparam int unsigned CLASS_BITS = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int unsigned TUSER_W = CLASS_BITS + NUM_PORTS
) (
    input logic clk,
    input logic rst_n,

    // STREAM
    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [BEAT_BITS-1:0] s_axis_tdata,
    input logic [BEAT_BYTES-1:0] s_axis_tkeep,
    input logic s_axis_tlast,
    input logic [TUSER_W-1:0] s_axis_tuser,

    // WRITE SLOT
    output logic port_slot_request,  // head cell staged and not in the slot
    output slot_cell_t port_slot_cell,
    output cell_data_t port_slot_data,
    input logic slot_port_grant,  // head cell enters the slot at this edge
    input logic slot_port_fire,
    input logic slot_port_drop,

    // STATISTICS
    output logic port_csr_frame,
    output logic port_csr_error_destination,
    output logic port_csr_error_length,
    output logic port_csr_error_keep
);

  localparam int unsigned BEAT_INDEX_W = $clog2(BEATS_PER_CELL);
  localparam int unsigned FRAME_BEATS = MAX_FRAME_BYTES / BEAT_BYTES;
  localparam int unsigned FRAME_BEATS_W = $clog2(FRAME_BEATS + 1);
  localparam int unsigned KEEP_COUNT_W = $clog2(BEAT_BYTES + 1);

  // STAGING CELLS
  logic [1:0] entry_full;
  slot_cell_t [1:0] entry_cell;
  logic [1:0][BEATS_PER_CELL-1:0][BEAT_BITS-1:0] entry_data;
  logic write_pointer;  // entry being assembled
  logic read_pointer;  // head entry, the one offered to the slot
  logic [BEAT_INDEX_W-1:0] beat_index;  // next beat position in the write entry
  logic in_slot;

  // FRAME STATE
  logic running;  // leaves reset one cycle after rst_n
  logic expect_first;
  logic discard;
  logic frame_errored;
  logic [FRAME_BEATS_W-1:0] frame_beats;  // beats taken before this one
  class_id_t frame_class;
  port_map_t frame_destinations;

  // BEAT DECODE
  logic beat_take;
  port_map_t beat_destinations;
  class_id_t beat_class;
  logic [KEEP_COUNT_W-1:0] keep_count;
  logic keep_contiguous;
  logic destination_error;
  logic length_error;
  logic keep_error;
  logic error_found;

  // SLOT OUTCOMES
  logic head_last;
  logic drop_purge;
  logic head_holds_first;
  logic assembly_first;
  logic local_drop;
  logic abort_cell;
  logic beat_write;
  logic cell_complete;

  assign s_axis_tready = running & ~entry_full[write_pointer];
  assign beat_take = s_axis_tvalid & s_axis_tready;

  always_comb begin
    beat_destinations = '0;
    beat_destinations[NUM_PORTS-1:0] = s_axis_tuser[NUM_PORTS-1:0];
    if (!expect_first) begin
      beat_destinations = frame_destinations;
    end
  end

  assign beat_class = expect_first ? class_id_t'(s_axis_tuser[NUM_PORTS+:CLASS_BITS]) : frame_class;

  always_comb begin
    keep_count = '0;
    for (int unsigned byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      keep_count = keep_count + KEEP_COUNT_W'(s_axis_tkeep[byte_index]);
    end
  end

  // ERROR CHECKS
  // A beat with tkeep zero carries no byte, so the length check only sees beats past byte 2,048
  // that carry data. Bytes before it are a multiple of eight while the frame has no error.
  assign keep_contiguous = ((s_axis_tkeep + 1'b1) & s_axis_tkeep) == '0;
  assign destination_error = expect_first && (s_axis_tuser[NUM_PORTS-1:0] == '0);
  assign length_error = (frame_beats == FRAME_BEATS_W'(FRAME_BEATS)) && (s_axis_tkeep != '0);
  assign keep_error = (s_axis_tkeep == '0) || !keep_contiguous ||
      (!s_axis_tlast && (s_axis_tkeep != '1));
  assign error_found = beat_take && !frame_errored &&
      (destination_error || length_error || keep_error);

  // DROP AND ERROR HANDLING
  // The entry behind a dropped head belongs to the same frame unless the head was its last cell.
  assign head_last = entry_cell[read_pointer].last;
  assign drop_purge = slot_port_fire && slot_port_drop && !head_last;

  // An error drops the frame locally while none of its cells has entered the slot. A head cell
  // granted in this very cycle counts as entered, so it is never purged under the slot.
  assign head_holds_first = entry_full[read_pointer] && entry_cell[read_pointer].first &&
      !head_last && !in_slot && !slot_port_grant;
  assign assembly_first = expect_first || ((beat_index != '0) && entry_cell[write_pointer].first);
  assign local_drop = error_found && !discard && !drop_purge &&
      (assembly_first || head_holds_first);
  assign abort_cell = error_found && !discard && !drop_purge && !local_drop;

  assign beat_write = beat_take && !discard && !error_found && !drop_purge;
  assign cell_complete = beat_write &&
      (s_axis_tlast || (beat_index == BEAT_INDEX_W'(BEATS_PER_CELL - 1)));

  // RESET RELEASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // FRAME TRACKING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_first  <= 1'b1;
      frame_errored <= 1'b0;
      frame_beats   <= '0;
    end else if (beat_take) begin
      expect_first  <= s_axis_tlast;
      frame_errored <= !s_axis_tlast && (frame_errored || error_found);
      if (s_axis_tlast) begin
        frame_beats <= '0;
      end else if (frame_beats != FRAME_BEATS_W'(FRAME_BEATS)) begin
        frame_beats <= frame_beats + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_class <= '0;
      frame_destinations <= '0;
    end else if (beat_take && expect_first) begin
      frame_class <= beat_class;
      frame_destinations <= beat_destinations;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard <= 1'b0;
    end else if (beat_take && s_axis_tlast) begin
      discard <= 1'b0;
    end else if (error_found || (drop_purge && !expect_first)) begin
      discard <= 1'b1;
    end
  end

  // STAGING DATA
  always_ff @(posedge clk) begin
    if (beat_write) begin
      entry_data[write_pointer][beat_index] <= s_axis_tdata;
    end
  end

  // STAGING CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_full <= '0;
      entry_cell <= '0;
      write_pointer <= 1'b0;
      read_pointer <= 1'b0;
      beat_index <= '0;
    end else begin
      // head leaves the slot
      if (slot_port_fire) begin
        entry_full[read_pointer] <= 1'b0;
        read_pointer <= !read_pointer;
      end

      // assembly
      if (beat_write) begin
        if (beat_index == '0) begin
          entry_cell[write_pointer].port <= port_id_t'(PORT_INDEX);
          entry_cell[write_pointer].first <= expect_first;
          entry_cell[write_pointer].error <= 1'b0;
          entry_cell[write_pointer].class_id <= beat_class;
          entry_cell[write_pointer].destinations <= beat_destinations;
        end
        entry_cell[write_pointer].last <= s_axis_tlast;
        entry_cell[write_pointer].fill <= cell_fill_t'({beat_index, 3'b000}) +
            cell_fill_t'(keep_count);
        if (cell_complete) begin
          entry_full[write_pointer] <= 1'b1;
          write_pointer <= !write_pointer;
          beat_index <= '0;
        end else begin
          beat_index <= beat_index + 1'b1;
        end
      end

      // abort cell in place of the partial cell
      if (abort_cell) begin
        entry_full[write_pointer] <= 1'b1;
        entry_cell[write_pointer] <= '{
            port: port_id_t'(PORT_INDEX),
            first: 1'b0,
            last: 1'b1,
            error: 1'b1,
            class_id: frame_class,
            destinations: frame_destinations,
            fill: '0
        };
        write_pointer <= !write_pointer;
        beat_index <= '0;
      end

      // local drop, with the staged first cell when there is one
      if (local_drop) begin
        beat_index <= '0;
        if (head_holds_first) begin
          entry_full[read_pointer] <= 1'b0;
          write_pointer <= read_pointer;
        end
      end

      // rest of a dropped frame
      if (drop_purge) begin
        entry_full[!read_pointer] <= 1'b0;
        write_pointer <= !read_pointer;
        beat_index <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_slot <= 1'b0;
    end else if (slot_port_grant) begin
      in_slot <= 1'b1;
    end else if (slot_port_fire) begin
      in_slot <= 1'b0;
    end
  end

  // SLOT VIEW
  assign port_slot_request = entry_full[read_pointer] && !in_slot;
  assign port_slot_cell = entry_cell[read_pointer];
  assign port_slot_data = cell_data_t'(entry_data[read_pointer]);

  // STATISTICS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_csr_frame <= 1'b0;
      port_csr_error_destination <= 1'b0;
      port_csr_error_length <= 1'b0;
      port_csr_error_keep <= 1'b0;
    end else begin
      port_csr_frame <= beat_take && s_axis_tlast && !frame_errored && !error_found;
      port_csr_error_destination <= error_found && destination_error;
      port_csr_error_length <= error_found && !destination_error && length_error;
      port_csr_error_keep <= error_found && !destination_error && !length_error;
    end
  end

endmodule
