// Release pipeline: counts released copies per frame and frees a frame after its last copy.
module mlw_release_pipeline
  import mlw_pkg::*;
#(
    parameter  int unsigned NUM_CELLS   = 4096,
    localparam int unsigned CELL_ADDR_W = $clog2(NUM_CELLS)
) (
    input logic clk,
    input logic rst_n,

    // FRAME RECORDS
    input logic ingress_queue_record_valid_s1,
    input cell_id_t ingress_queue_record_frame_s1,
    input frame_record_t ingress_queue_record_s1,

    // RELEASES
    input logic egress_queue_release_valid,
    input cell_id_t egress_queue_release_frame,
    input logic state_release_valid,
    input cell_id_t state_release_frame,
    output logic release_state_pushout_ready,

    // FREED FRAMES
    output logic queue_buffer_chain_valid,
    output chain_t queue_buffer_chain,
    input logic buffer_queue_chain_pause,
    output logic queue_admission_free_valid,
    output frame_record_t queue_admission_free_record,
    output logic queue_admission_pushout_counted
);

  localparam int unsigned PUSHOUT_DEPTH = 4;
  localparam int unsigned PUSHOUT_COUNT_W = $clog2(PUSHOUT_DEPTH + 1);

  // Four frames share one 16-bit count word, so the count RAM fills one macro at full size.
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned COUNT_WORDS = NUM_CELLS / SLOTS;
  localparam int unsigned WORD_ADDR_W = CELL_ADDR_W - SLOT_W;

  // A stored count stays below planned, which is at most 16, so it fits in four bits.
  localparam int unsigned RELEASED_W = COPIES_W - 1;

  typedef logic [CELL_ADDR_W-1:0] frame_index_t;
  typedef logic [WORD_ADDR_W-1:0] word_address_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [RELEASED_W-1:0] released_t;
  typedef released_t [SLOTS-1:0] count_word_t;

  // PUSHOUT RELEASE FIFO
  logic pushout_pop;
  frame_index_t pushout_frame;
  logic pushout_empty;
  logic pushout_full;
  logic [PUSHOUT_COUNT_W-1:0] pushout_count_unused;

  // SELECT STAGE
  logic release_valid_r0;
  logic release_pushout_r0;
  frame_index_t release_frame_r0;

  // UPDATE STAGE
  logic release_valid_r1;
  logic release_pushout_r1;
  frame_index_t release_frame_r1;
  word_address_t release_word_r1;
  slot_t release_slot_r1;
  frame_record_t record_r1;
  count_word_t count_read_r1;
  count_word_t count_word_r1;
  copies_t released_r1;
  copies_t released_next_r1;
  count_word_t count_write_data_r1;
  logic freed_r1;
  logic count_write_r1;

  // FORWARDING FROM THE LAST WRITE
  logic update_valid_r2;
  word_address_t update_word_r2;
  count_word_t update_data_r2;

  // WRITTEN COUNT WORDS
  logic [COUNT_WORDS-1:0] word_written;

  mlw_fifo #(
      .WIDTH(CELL_ADDR_W),
      .DEPTH(PUSHOUT_DEPTH)
  ) u_pushout_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (state_release_valid),
      .push_data(state_release_frame[CELL_ADDR_W-1:0]),
      .pop      (pushout_pop),
      .pop_data (pushout_frame),
      .empty    (pushout_empty),
      .full     (pushout_full),
      .count    (pushout_count_unused)
  );

  // The FIFO takes the accepted pushout in the cycle it is checked, so ready needs one free slot.
  assign release_state_pushout_ready = !pushout_full && !buffer_queue_chain_pause;

  // Frame ids are carried at full width, so a smaller build leaves the top bits unused.
  if (CELL_ADDR_W < CELL_W) begin : g_narrow_frame
    logic [CELL_W-CELL_ADDR_W-1:0] frame_unused;
    assign frame_unused = egress_queue_release_frame[CELL_W-1:CELL_ADDR_W]
        ^ state_release_frame[CELL_W-1:CELL_ADDR_W]
        ^ ingress_queue_record_frame_s1[CELL_W-1:CELL_ADDR_W];
  end

  // SELECT
  // Egress releases are never held, so pushout releases wait for a free cycle.
  assign pushout_pop = !pushout_empty && !egress_queue_release_valid && !buffer_queue_chain_pause;
  assign release_valid_r0 = egress_queue_release_valid || pushout_pop;
  assign release_pushout_r0 = !egress_queue_release_valid;
  assign release_frame_r0 = egress_queue_release_valid
      ? egress_queue_release_frame[CELL_ADDR_W-1:0] : pushout_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_r1 <= 1'b0;
    end else begin
      release_valid_r1 <= release_valid_r0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_frame_r1   <= '0;
      release_pushout_r1 <= 1'b0;
    end else if (release_valid_r0) begin
      release_frame_r1   <= release_frame_r0;
      release_pushout_r1 <= release_pushout_r0;
    end
  end

  // RECORD AND COUNT RAMS
  mlw_sram_2p #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(frame_record_t))
  ) u_record (
      .clk          (clk),
      .read_enable  (release_valid_r0),
      .read_address (release_frame_r0),
      .read_data    (record_r1),
      .write_enable (ingress_queue_record_valid_s1),
      .write_address(ingress_queue_record_frame_s1[CELL_ADDR_W-1:0]),
      .write_data   (ingress_queue_record_s1)
  );

  assign release_word_r1 = release_frame_r1[CELL_ADDR_W-1:SLOT_W];
  assign release_slot_r1 = release_frame_r1[SLOT_W-1:0];

  mlw_sram_2p #(
      .DEPTH(COUNT_WORDS),
      .WIDTH($bits(count_word_t))
  ) u_count (
      .clk          (clk),
      .read_enable  (release_valid_r0),
      .read_address (release_frame_r0[CELL_ADDR_W-1:SLOT_W]),
      .read_data    (count_read_r1),
      .write_enable (count_write_r1),
      .write_address(release_word_r1),
      .write_data   (count_write_data_r1)
  );

  // UPDATE
  // A release in the word written in the previous cycle read the count RAM during that write. A
  // word never written since reset holds no count yet, so all its frames read zero.
  always_comb begin
    if (update_valid_r2 && (update_word_r2 == release_word_r1)) begin
      count_word_r1 = update_data_r2;
    end else if (word_written[release_word_r1]) begin
      count_word_r1 = count_read_r1;
    end else begin
      count_word_r1 = '0;
    end
  end

  assign released_r1 = copies_t'(count_word_r1[release_slot_r1]);
  assign released_next_r1 = released_r1 + copies_t'(1);
  assign freed_r1 = (released_next_r1 == record_r1.planned);

  // The last release puts the count back to zero for the next frame with this id. A frame freed
  // by its first release leaves a zero count and needs no write.
  always_comb begin
    count_write_data_r1 = count_word_r1;
    count_write_data_r1[release_slot_r1] = freed_r1 ? '0 : released_t'(released_next_r1);
  end

  assign count_write_r1 = release_valid_r1 && (!freed_r1 || (released_r1 != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_r2 <= 1'b0;
    end else begin
      update_valid_r2 <= count_write_r1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_word_r2 <= '0;
      update_data_r2 <= '0;
    end else if (count_write_r1) begin
      update_word_r2 <= release_word_r1;
      update_data_r2 <= count_write_data_r1;
    end
  end

  // WRITTEN WORDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_written <= '0;
    end else if (count_write_r1) begin
      word_written[release_word_r1] <= 1'b1;
    end
  end

  // FREED FRAME OUTPUT
  // The pushout mark is raised for every counted pushout release, with or without a free. The
  // pushout engine retires its oldest promise on each one, because pushout releases are counted in
  // the order they were done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_buffer_chain_valid <= 1'b0;
      queue_admission_free_valid <= 1'b0;
      queue_admission_pushout_counted <= 1'b0;
    end else begin
      queue_buffer_chain_valid <= release_valid_r1 && freed_r1;
      queue_admission_free_valid <= release_valid_r1 && freed_r1;
      queue_admission_pushout_counted <= release_valid_r1 && release_pushout_r1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_buffer_chain <= '0;
      queue_admission_free_record <= '0;
    end else if (release_valid_r1 && freed_r1) begin
      queue_buffer_chain <= '{
          head: cell_id_t'(release_frame_r1),
          tail: record_r1.tail,
          cells: record_r1.cells
      };
      queue_admission_free_record <= record_r1;
    end
  end

endmodule
