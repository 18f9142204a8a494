// Decision slots and per-stream state of the replication engine: generation, recovery, timeout.
module mlw_frer_decision
  import mlw_frer_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_STREAMS = 32,
    localparam int unsigned STREAM_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1,
    localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // PORTS
    input logic [NUM_PORTS-1:0] port_decision_request,
    input header_t [NUM_PORTS-1:0] port_decision_header,
    input logic [NUM_PORTS-1:0][STREAM_W-1:0] port_decision_stream,
    output logic [NUM_PORTS-1:0] decision_port_grant,
    output logic [NUM_PORTS-1:0] decision_port_verdict,
    output edit_e decision_port_edit,
    output logic [SEQ_W-1:0] decision_port_sequence,

    // REGISTER WRITES
    input logic regs_control_write,
    input logic regs_gen_seq_write,
    input logic [STREAM_W-1:0] regs_write_stream,
    input stream_control_t regs_control_value,
    input logic [SEQ_W-1:0] regs_gen_seq_value,

    // COUNTER READS
    input logic regs_counter_read,
    output logic decision_counter_read,
    output logic [STREAM_W-1:0] decision_counter_stream,
    output logic decision_late_read,
    output logic [STREAM_W-1:0] decision_late_stream,

    // STATE FOR READS
    output stream_control_t [NUM_STREAMS-1:0] stream_control,
    output logic [NUM_STREAMS-1:0][SEQ_W-1:0] stream_gen_seq,
    output recovery_t [NUM_STREAMS-1:0] stream_recovery,

    // STATISTICS EVENTS, one cycle after the decision or tick
    output logic event_valid,
    output logic [STREAM_W-1:0] event_stream,
    output outcome_t event_outcome,
    output logic [LOST_W-1:0] event_lost,
    output logic [NUM_STREAMS-1:0] event_resets
);

  // SLOT COUNTERS
  // The select stage works one cycle ahead of the decision, so in cycle 0 it serves the port that
  // owns cycle 1.
  localparam logic [PORT_W-1:0] LAST_PORT = PORT_W'(NUM_PORTS - 1);
  localparam logic [PORT_W-1:0] FIRST_SELECT = (NUM_PORTS > 1) ? PORT_W'(1) : '0;

  logic [PORT_W-1:0] select_port_q;
  logic [TICK_W-1:0] tick_count_q;
  logic tick;

  assign tick = &tick_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_port_q <= FIRST_SELECT;
      tick_count_q  <= '0;
    end else if (running) begin
      select_port_q <= (select_port_q == LAST_PORT) ? '0 : select_port_q + 1'b1;
      tick_count_q  <= tick_count_q + 1'b1;
    end
  end

  // SELECT STAGE
  logic select_valid;
  logic decide_valid_q;
  logic [PORT_W-1:0] decide_port_q;
  logic [STREAM_W-1:0] decide_stream_q;
  header_t decide_header_q;

  // A counter read takes the RAM read of the select stage, and the slot with it. When the slot's
  // port lost its previous slot that way, the port is granted and reads its counter word late, in
  // the decide stage, which takes the next slot instead. No port loses two slots in a row.
  logic select_request;
  logic read_deferred;
  logic slot_taken;
  logic late_read_q;
  logic [NUM_PORTS-1:0] slot_lost_q;  // last slot taken while the port had a frame ready

  assign select_request = running && port_decision_request[select_port_q];
  assign read_deferred = regs_counter_read && select_request && slot_lost_q[select_port_q];
  assign slot_taken = (regs_counter_read && !read_deferred) || late_read_q;
  assign select_valid = select_request && !slot_taken;
  assign decision_counter_read = select_valid && !read_deferred;
  assign decision_counter_stream = port_decision_stream[select_port_q];
  assign decision_late_read = late_read_q;
  assign decision_late_stream = decide_stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_read_q <= 1'b0;
      slot_lost_q <= '0;
    end else begin
      late_read_q <= read_deferred;
      if (running) begin
        slot_lost_q[select_port_q] <= select_request && slot_taken;
      end
    end
  end

  always_comb begin
    decision_port_grant = '0;
    decision_port_grant[select_port_q] = select_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid_q <= 1'b0;
    end else begin
      decide_valid_q <= select_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      decide_port_q   <= select_port_q;
      decide_stream_q <= port_decision_stream[select_port_q];
      decide_header_q <= port_decision_header[select_port_q];
    end
  end

  // DECISION STAGE
  stream_function_e control_function;
  logic control_match;
  logic control_take_tagless;
  logic [HISTORY_LENGTH_W-1:0] control_history;
  recovery_t recovery;
  logic [SEQ_W-1:0] gen_seq;

  assign control_function = stream_control[decide_stream_q].stream_function;
  assign control_match = stream_control[decide_stream_q].match;
  assign control_take_tagless = stream_control[decide_stream_q].take_tagless;
  assign control_history = stream_control[decide_stream_q].history_length;
  assign recovery = stream_recovery[decide_stream_q];
  assign gen_seq = stream_gen_seq[decide_stream_q];

  // Recovery arithmetic
  logic [SEQ_W-1:0] delta;
  logic [SEQ_W-1:0] negated;
  logic [SEQ_W-1:0] distance;  // |delta|, up to 32,768
  logic [HISTORY_MAX-1:0] length_mask;
  logic [HISTORY_MAX-1:0] lost_window;
  logic [SHIFT_W-1:0] back_position;
  logic [SHIFT_W-1:0] forward_shift;
  logic rogue;
  logic seen;

  assign delta = decide_header_q.seq - recovery.recovered;
  assign negated = -delta;
  assign distance = delta[SEQ_W-1] ? negated : delta;
  assign length_mask = ~({HISTORY_MAX{1'b1}} << control_history);
  assign rogue = distance >= SEQ_W'(control_history);
  assign back_position = negated[SHIFT_W-1:0];
  assign forward_shift = SHIFT_W'(delta);
  assign seen = recovery.history[back_position];
  assign lost_window = length_mask & ~(length_mask >> forward_shift);

  edit_e edit;
  outcome_t outcome;
  recovery_t recovery_next;
  logic [SEQ_W-1:0] gen_seq_next;
  logic recovery_update;
  logic count_lost;

  always_comb begin
    edit = EDIT_NONE;
    outcome = '0;
    recovery_next = recovery;
    gen_seq_next = gen_seq + 1'b1;
    recovery_update = 1'b0;
    count_lost = 1'b0;

    if (decide_header_q.stream_valid) begin
      case (control_function)
        FUNCTION_GENERATE: begin
          if (decide_header_q.long_enough) begin
            edit = EDIT_INSERT;
            outcome.generated = 1'b1;
          end
        end

        FUNCTION_RECOVER, FUNCTION_RECOVER_STRIP: begin
          if (!decide_header_q.has_rtag) begin
            outcome.tagless = 1'b1;
            if (!control_take_tagless) begin
              edit = EDIT_DROP;
            end
          end else if (recovery.take_any) begin
            outcome.passed = 1'b1;
            recovery_next = '{
                take_any: 1'b0,
                recovered: decide_header_q.seq,
                history: HISTORY_MAX'(1)
            };
          end else if (control_match) begin
            if (delta == '0) begin
              outcome.discarded = 1'b1;
            end else begin
              outcome.passed = 1'b1;
              outcome.out_of_order = delta != SEQ_W'(1);
              recovery_next.recovered = decide_header_q.seq;
            end
          end else if (rogue) begin
            outcome.rogue = 1'b1;
          end else if (delta[SEQ_W-1] || delta == '0) begin
            if (seen) begin
              outcome.discarded = 1'b1;
            end else begin
              outcome.passed = 1'b1;
              outcome.out_of_order = 1'b1;
              recovery_next.history[back_position] = 1'b1;
            end
          end else begin
            outcome.passed = 1'b1;
            outcome.out_of_order = delta != SEQ_W'(1);
            count_lost = 1'b1;
            recovery_next.recovered = decide_header_q.seq;
            recovery_next.history = ((recovery.history << forward_shift) & length_mask) |
                HISTORY_MAX'(1);
          end

          if (outcome.passed || outcome.discarded || outcome.rogue) begin
            if (outcome.discarded || outcome.rogue) begin
              edit = EDIT_DROP;
            end else if (control_function == FUNCTION_RECOVER_STRIP) begin
              edit = EDIT_STRIP;
            end
          end
          recovery_update = outcome.passed;
        end

        default: ;
      endcase
    end
  end

  // Verdict back to the port
  always_comb begin
    decision_port_verdict = '0;
    decision_port_verdict[decide_port_q] = decide_valid_q;
  end

  assign decision_port_edit = edit;
  assign decision_port_sequence = gen_seq;

  // RESET TIMEOUT
  // Every stream counts down in the tick cycle, so the timers are flops and not RAM.
  logic [NUM_STREAMS-1:0][TIMEOUT_W-1:0] timer_q;
  logic [NUM_STREAMS-1:0] timeout;
  logic [NUM_STREAMS-1:0] decided_here;
  logic [NUM_STREAMS-1:0] control_written;

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      decided_here[stream] = decide_valid_q && decide_stream_q == STREAM_W'(stream);
      timeout[stream] = tick && !stream_recovery[stream].take_any &&
          stream_control[stream].timeout != '0 && timer_q[stream] <= TIMEOUT_W'(1) &&
          !(decided_here[stream] && recovery_update);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (control_written[stream]) begin
          timer_q[stream] <= regs_control_value.timeout;
        end else if (decided_here[stream] && recovery_update) begin
          timer_q[stream] <= stream_control[stream].timeout;
        end else if (tick && !stream_recovery[stream].take_any && timer_q[stream] != '0) begin
          timer_q[stream] <= timer_q[stream] - 1'b1;
        end
      end
    end
  end

  // STREAM STATE
  // Only a new function or algorithm restarts recovery. A new history length keeps the state and
  // refits the history. Bits added by a longer length are set, because the old length would have
  // refused those numbers as rogues.
  logic [NUM_STREAMS-1:0] recovery_restart;
  logic [HISTORY_MAX-1:0] written_length_mask;
  recovery_t [NUM_STREAMS-1:0] recovery_kept;

  assign written_length_mask = ~({HISTORY_MAX{1'b1}} << regs_control_value.history_length);

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      recovery_kept[stream] = (decided_here[stream] && recovery_update) ? recovery_next :
          stream_recovery[stream];
      if (control_written[stream]) begin
        recovery_kept[stream].history = written_length_mask & (recovery_kept[stream].history |
            (recovery_kept[stream].take_any ? '0 :
            ({HISTORY_MAX{1'b1}} << stream_control[stream].history_length)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_control  <= {NUM_STREAMS{CONTROL_RESET}};
      stream_gen_seq  <= '0;
      stream_recovery <= {NUM_STREAMS{RECOVERY_RESET}};
    end else begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (control_written[stream]) begin
          stream_control[stream] <= regs_control_value;
        end

        if (regs_gen_seq_write && regs_write_stream == STREAM_W'(stream)) begin
          stream_gen_seq[stream] <= regs_gen_seq_value;
        end else if (decided_here[stream] && outcome.generated) begin
          stream_gen_seq[stream] <= gen_seq_next;
        end

        if (recovery_restart[stream] || timeout[stream]) begin
          stream_recovery[stream] <= RECOVERY_RESET;
        end else if (control_written[stream] || (decided_here[stream] && recovery_update)) begin
          stream_recovery[stream] <= recovery_kept[stream];
        end
      end
    end
  end

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      control_written[stream] = regs_control_write && regs_write_stream == STREAM_W'(stream);
      recovery_restart[stream] = control_written[stream] &&
          (regs_control_value.stream_function != stream_control[stream].stream_function ||
           regs_control_value.match != stream_control[stream].match);
    end
  end

  // EVENT STAGE
  // The lost count needs a population count, so it is taken from registered bits a cycle later.
  logic [HISTORY_MAX-1:0] lost_seen_q;
  logic [SHIFT_W-1:0] lost_shift_q;
  logic lost_valid_q;
  logic [LOST_W-1:0] seen_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid  <= 1'b0;
      event_resets <= '0;
      lost_valid_q <= 1'b0;
    end else begin
      event_valid  <= decide_valid_q;
      event_resets <= timeout & ~recovery_restart;
      lost_valid_q <= decide_valid_q && count_lost;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_valid_q) begin
      event_stream  <= decide_stream_q;
      event_outcome <= outcome;
      lost_seen_q   <= recovery.history & lost_window;
      lost_shift_q  <= forward_shift;
    end
  end

  always_comb begin
    seen_count = '0;
    for (int position = 0; position < HISTORY_MAX; position++) begin
      seen_count += LOST_W'(lost_seen_q[position]);
    end
  end

  assign event_lost = lost_valid_q ? LOST_W'(lost_shift_q) - seen_count : '0;

endmodule
