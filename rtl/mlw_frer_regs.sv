// APB registers and per-stream statistics of the replication engine.
module mlw_frer_regs
  import mlw_frer_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_STREAMS = 32,
    parameter int unsigned USER_W = 19,
    localparam int unsigned STREAM_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // APB
    input logic psel,
    input logic penable,
    input logic pwrite,
    // verilator lint_off UNUSEDSIGNAL
    // paddr[1:0] is ignored, and no register takes every bit of a written word.
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    // STREAM STATE
    output logic regs_control_write,
    output logic regs_gen_seq_write,
    output logic [STREAM_W-1:0] regs_write_stream,
    output stream_control_t regs_control_value,
    output logic [SEQ_W-1:0] regs_gen_seq_value,
    input stream_control_t [NUM_STREAMS-1:0] stream_control,
    input logic [NUM_STREAMS-1:0][SEQ_W-1:0] stream_gen_seq,
    input recovery_t [NUM_STREAMS-1:0] stream_recovery,

    // COUNTER READS
    input logic decision_counter_read,
    input logic [STREAM_W-1:0] decision_counter_stream,
    input logic decision_late_read,
    input logic [STREAM_W-1:0] decision_late_stream,
    output logic regs_counter_read,

    // STATISTICS EVENTS
    input logic event_valid,
    input logic [STREAM_W-1:0] event_stream,
    input outcome_t event_outcome,
    input logic [LOST_W-1:0] event_lost,
    input logic [NUM_STREAMS-1:0] event_resets
);

  localparam int unsigned STREAM_BLOCK_W = 10;  // paddr[15:6]
  localparam logic [STREAM_BLOCK_W-1:0] FIRST_STREAM_BLOCK = 10'd4;  // 0x0100
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {
    8'd0, 8'(USER_W), 8'(NUM_STREAMS), 8'(NUM_PORTS)
  };

  typedef enum logic [1:0] {
    GROUP_NONE,
    GROUP_ID,
    GROUP_BUILD,
    GROUP_STREAM
  } group_e;

  typedef struct packed {
    group_e group;
    logic read_only;
    logic [STREAM_W-1:0] stream;
    stream_word_e word;
  } decode_t;

  // APB PHASES
  logic apb_setup;
  logic write_pending;  // second access cycle of a write that is not refused

  // ADDRESS DECODE
  logic [STREAM_BLOCK_W-1:0] stream_block;
  decode_t setup_decode;

  assign stream_block = paddr[15:6] - FIRST_STREAM_BLOCK;

  always_comb begin
    setup_decode = '{
        group: GROUP_NONE,
        read_only: 1'b1,
        stream: stream_block[STREAM_W-1:0],
        word: stream_word_e'(paddr[5:2])
    };
    if (paddr[15:3] == '0) begin
      setup_decode.group = paddr[2] ? GROUP_BUILD : GROUP_ID;
    end else if (paddr[15:6] >= FIRST_STREAM_BLOCK &&
                 stream_block < STREAM_BLOCK_W'(NUM_STREAMS) &&
                 paddr[5:2] <= WORD_GENERATED) begin
      setup_decode.group = GROUP_STREAM;
      setup_decode.read_only = paddr[5:2] == WORD_RECOVERY;
    end
  end

  decode_t access_decode;
  logic access_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_decode <= '{group: GROUP_NONE, read_only: 1'b1, stream: '0, word: WORD_CONTROL};
    end else if (apb_setup) begin
      access_decode <= setup_decode;
    end
  end

  assign access_error = access_decode.group == GROUP_NONE || (pwrite && access_decode.read_only);

  // WRITE STROBES
  logic stream_write;
  logic [HISTORY_LENGTH_W-1:0] history_value;

  assign stream_write = write_pending && access_decode.group == GROUP_STREAM;
  assign regs_control_write = stream_write && access_decode.word == WORD_CONTROL;
  assign regs_gen_seq_write = stream_write && access_decode.word == WORD_GEN_SEQ;
  assign regs_write_stream = access_decode.stream;
  assign regs_gen_seq_value = pwdata[SEQ_W-1:0];

  always_comb begin
    if (pwdata[13:8] < HISTORY_LENGTH_W'(HISTORY_MIN)) begin
      history_value = HISTORY_LENGTH_W'(HISTORY_MIN);
    end else if (pwdata[13:8] > HISTORY_LENGTH_W'(HISTORY_MAX)) begin
      history_value = HISTORY_LENGTH_W'(HISTORY_MAX);
    end else begin
      history_value = pwdata[13:8];
    end
  end

  assign regs_control_value = '{
          timeout: pwdata[31:16],
          history_length: history_value,
          take_tagless: pwdata[3],
          match: pwdata[2],
          stream_function: stream_function_e'(pwdata[1:0])
      };

  // STATISTICS
  // Seven counters of a stream share one RAM word. RESETS stays in flops, because one tick cycle
  // can time out every stream at once.
  typedef logic [RAM_COUNTERS-1:0][STATISTIC_W-1:0] counter_word_t;

  logic counter_word_read;
  logic [STREAM_W-1:0] counter_read_stream;
  counter_word_t ram_read_data;
  logic counter_write;
  logic [STREAM_W-1:0] counter_write_stream;
  counter_word_t counter_write_word;

  mlw_sram_2p #(
      .DEPTH(NUM_STREAMS),
      .WIDTH($bits(counter_word_t))
  ) u_counter_ram (
      .clk          (clk),
      .read_enable  (counter_word_read),
      .read_address (counter_read_stream),
      .read_data    (ram_read_data),
      .write_enable (counter_write),
      .write_address(counter_write_stream),
      .write_data   (counter_write_word)
  );

  // Counter reads
  // A RAM counter read uses the RAM in its setup cycle, where the select stage or a late read of
  // the decide stage would otherwise read. The decision pipeline keeps the three apart.
  logic setup_ram_counter;

  assign setup_ram_counter = setup_decode.group == GROUP_STREAM &&
      setup_decode.word >= WORD_PASSED && setup_decode.word != WORD_RESETS;
  assign regs_counter_read = apb_setup && !pwrite && setup_ram_counter;
  assign counter_word_read = regs_counter_read || decision_counter_read || decision_late_read;

  always_comb begin
    if (regs_counter_read) begin
      counter_read_stream = setup_decode.stream;
    end else if (decision_late_read) begin
      counter_read_stream = decision_late_stream;
    end else begin
      counter_read_stream = decision_counter_stream;
    end
  end

  // Last write, for the reads that missed it
  logic last_write_q;
  logic [STREAM_W-1:0] last_write_stream_q;
  counter_word_t last_write_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_q <= 1'b0;
    end else begin
      last_write_q <= counter_write;
    end
  end

  always_ff @(posedge clk) begin
    if (counter_write) begin
      last_write_stream_q <= counter_write_stream;
      last_write_word_q   <= counter_write_word;
    end
  end

  // Counter word stage
  // The word read for decision d arrives in d and has missed the writes at the ends of d - 1 and d.
  logic word_read_q;
  logic late_word_q;  // the event stage's word is read late and is on the RAM output
  logic [STREAM_W-1:0] word_stream_q;
  counter_word_t counter_word_q;
  counter_word_t word_forwarded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_read_q <= 1'b0;
      late_word_q <= 1'b0;
    end else begin
      word_read_q <= decision_counter_read;
      late_word_q <= decision_late_read;
    end
  end

  always_ff @(posedge clk) begin
    if (decision_counter_read) begin
      word_stream_q <= decision_counter_stream;
    end
  end

  always_comb begin
    if (counter_write && counter_write_stream == word_stream_q) begin
      word_forwarded = counter_write_word;
    end else if (last_write_q && last_write_stream_q == word_stream_q) begin
      word_forwarded = last_write_word_q;
    end else begin
      word_forwarded = ram_read_data;
    end
  end

  always_ff @(posedge clk) begin
    if (word_read_q) begin
      counter_word_q <= word_forwarded;
    end
  end

  // Event stage
  logic counter_clear;
  logic [RAM_COUNTERS-1:0] clear_field;
  logic [NUM_STREAMS-1:0][RAM_COUNTERS-1:0] cleared_q;  // counter reads as zero
  logic [RAM_COUNTERS-1:0][LOST_W-1:0] event_amount;
  logic [RAM_COUNTERS-1:0] field_zero;

  assign counter_clear = stream_write && access_decode.word >= WORD_PASSED &&
      access_decode.word != WORD_RESETS;

  always_comb begin
    clear_field = '0;
    clear_field[ram_field(access_decode.word)] = counter_clear;
  end

  always_comb begin
    event_amount = '0;
    event_amount[RAM_PASSED] = LOST_W'(event_outcome.passed);
    event_amount[RAM_DISCARDED] = LOST_W'(event_outcome.discarded);
    event_amount[RAM_OUT_OF_ORDER] = LOST_W'(event_outcome.out_of_order);
    event_amount[RAM_ROGUE] = LOST_W'(event_outcome.rogue);
    event_amount[RAM_LOST] = event_lost;
    event_amount[RAM_TAGLESS] = LOST_W'(event_outcome.tagless);
    event_amount[RAM_GENERATED] = LOST_W'(event_outcome.generated);
  end

  // A late read was issued in the decide stage and has missed only the write at its end
  counter_word_t event_word;

  assign event_word = !late_word_q ? counter_word_q :
      (last_write_q && last_write_stream_q == event_stream) ? last_write_word_q : ram_read_data;
  assign counter_write = event_valid;
  assign counter_write_stream = event_stream;

  always_comb begin
    for (int field = 0; field < RAM_COUNTERS; field++) begin
      field_zero[field] = cleared_q[event_stream][field] ||
          (clear_field[field] && access_decode.stream == event_stream);
      counter_write_word[field] =
          saturating_add(field_zero[field] ? '0 : event_word[field], event_amount[field]);
    end
  end

  // A clear that meets the write of its own stream is already in the written word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= '1;
    end else begin
      if (counter_write) begin
        cleared_q[counter_write_stream] <= '0;
      end
      if (counter_clear && !(counter_write && counter_write_stream == access_decode.stream)) begin
        cleared_q[access_decode.stream] <= cleared_q[access_decode.stream] | clear_field;
      end
    end
  end

  // RESETS
  logic [NUM_STREAMS-1:0][STATISTIC_W-1:0] resets_count;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    mlw_stat_counter #(
        .WIDTH(STATISTIC_W)
    ) u_resets (
        .clk(clk),
        .rst_n(rst_n),
        .clear (stream_write && access_decode.stream == STREAM_W'(stream) &&
                access_decode.word == WORD_RESETS),
        .amount(event_resets[stream]),
        .count(resets_count[stream])
    );
  end

  // READ MUX
  // A counter read takes its word in the first access cycle, which holds the RAM read of the setup
  // cycle. Only the write at the end of the setup cycle can have been missed.
  counter_word_t access_word;
  logic [STATISTIC_W-1:0] access_counter;
  logic [APB_DATA_W-1:0] read_data;
  logic [APB_DATA_W-1:0] stream_read_data;

  assign access_word = (last_write_q && last_write_stream_q == access_decode.stream) ?
      last_write_word_q : ram_read_data;
  assign access_counter = cleared_q[access_decode.stream][ram_field(
      access_decode.word
  )] ? '0 : access_word[ram_field(
      access_decode.word
  )];

  always_comb begin
    case (access_decode.word)
      WORD_CONTROL: begin
        stream_read_data = {
          stream_control[access_decode.stream].timeout,
          2'b00,
          stream_control[access_decode.stream].history_length,
          4'd0,
          stream_control[access_decode.stream].take_tagless,
          stream_control[access_decode.stream].match,
          stream_control[access_decode.stream].stream_function
        };
      end
      WORD_GEN_SEQ: stream_read_data = APB_DATA_W'(stream_gen_seq[access_decode.stream]);
      WORD_RECOVERY: begin
        stream_read_data = {
          15'd0,
          stream_recovery[access_decode.stream].take_any,
          stream_recovery[access_decode.stream].recovered
        };
      end
      WORD_RESETS: stream_read_data = resets_count[access_decode.stream];
      default: stream_read_data = access_counter;
    endcase
  end

  always_comb begin
    case (access_decode.group)
      GROUP_ID: read_data = FRER_ID;
      GROUP_BUILD: read_data = BUILD_VALUE;
      GROUP_STREAM: read_data = stream_read_data;
      default: read_data = '0;
    endcase
  end

  // ACCESS STAGE
  mlw_apb_access #(
      .DATA_W(APB_DATA_W)
  ) u_apb_access (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (running),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .access_setup    (apb_setup),
      .access_error    (access_error),
      .access_read_data(read_data),
      .access_write    (write_pending)
  );

endmodule
