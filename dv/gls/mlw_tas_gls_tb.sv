// Gate-level check of the scheduled-traffic egress: reset from X, frames on both MACs, a gate list.
`timescale 1ns / 1ps
module mlw_tas_gls_tb #(
    parameter int NUM_CLASSES = 8
);

  localparam int LIST_DEPTH = 64;
  localparam int LENGTH_W = 12;
  localparam int NUM_MACS = 2;
  localparam int EXPRESS = 0;
  localparam int PREEMPTABLE = 1;
  localparam int MAX_BEATS = 64;
  localparam int WAIT_LIMIT = 2000;
  localparam real PERIOD = 15.625;
  localparam longint START_TIME = 64'd1_000_000;

  // Register addresses
  localparam logic [15:0] ID_ADDRESS = 16'h0000;
  localparam logic [15:0] BUILD_ADDRESS = 16'h0004;
  localparam logic [15:0] FRAME_PREEMPTION_ADDRESS = 16'h000c;
  localparam logic [15:0] STATUS_ADDRESS = 16'h001c;
  localparam logic [15:0] TX_FRAMES_ADDRESS = 16'h1000;
  localparam logic [15:0] GUARD_BAND_WAITS_ADDRESS = 16'h1004;
  localparam logic [15:0] LENGTH_MISMATCH_ADDRESS = 16'h1008;
  localparam logic [15:0] UNMAPPED_ADDRESS = 16'h3000;
  localparam logic [15:0] CONTROL_ADDRESS = 16'h0008;
  localparam logic [15:0] CONFIG_CHANGE_ADDRESS = 16'h0018;
  localparam logic [15:0] ADMIN_BASE_TIME_ADDRESS = 16'h0020;
  localparam logic [15:0] ADMIN_CYCLE_TIME_ADDRESS = 16'h0028;
  localparam logic [15:0] ADMIN_LIST_LENGTH_ADDRESS = 16'h002c;
  localparam logic [15:0] OPER_CYCLE_TIME_ADDRESS = 16'h0038;
  localparam logic [15:0] OPER_LIST_LENGTH_ADDRESS = 16'h003c;
  localparam logic [15:0] CONFIG_CHANGE_TIME_ADDRESS = 16'h0040;
  localparam logic [15:0] ADMIN_GATES_ADDRESS = 16'h0400;
  localparam logic [15:0] ADMIN_INTERVAL_ADDRESS = 16'h0404;
  localparam logic [15:0] OPER_GATES_ADDRESS = 16'h0800;
  localparam logic [15:0] OPER_INTERVAL_ADDRESS = 16'h0804;
  localparam logic [31:0] ID_VALUE = 32'h4d4c_5401;
  localparam logic [31:0] BUILD_VALUE = {16'd0, 8'(LIST_DEPTH), 8'(NUM_CLASSES)};

  // Classes of the three frames (5, 2 and 6 at 8 classes, 1, 0 and 1 at 2)
  localparam int EXPRESS_CLASS = (NUM_CLASSES > 5) ? 5 : NUM_CLASSES - 1;
  localparam int PREEMPTABLE_CLASS = (NUM_CLASSES > 2) ? 2 : 0;
  localparam int MISMATCH_CLASS = (NUM_CLASSES > 6) ? 6 : NUM_CLASSES - 1;
  localparam logic [31:0] PREEMPTION_VALUE = 32'(1) << PREEMPTABLE_CLASS;

  // Gate control list: the express class open for 6,000 ns of every 10,000, the others closed
  localparam longint CYCLE_TIME = 10_000;
  localparam longint OPEN_INTERVAL = 6_000;
  localparam longint CLOSED_INTERVAL = 4_000;
  localparam logic [31:0] OPEN_GATES = 32'(1) << EXPRESS_CLASS;
  localparam int SCHEDULED_BYTES = 100;
  localparam longint SCHEDULED_WIRE_TIME = (SCHEDULED_BYTES + 24) * 8;

  // A start is judged on time_ns three cycles back and shows a cycle later, 62 or 63 ns in all.
  localparam longint WINDOW_LAG = 63;

  logic clk = 1'b0;
  logic rst_n;
  logic [63:0] time_ns;
  longint cycle_count = 0;

  logic [NUM_CLASSES-1:0] s_axis_tvalid;
  logic [NUM_CLASSES-1:0] s_axis_tready;
  logic [NUM_CLASSES*64-1:0] s_axis_tdata;
  logic [NUM_CLASSES*8-1:0] s_axis_tkeep;
  logic [NUM_CLASSES-1:0] s_axis_tlast;
  logic [NUM_CLASSES*LENGTH_W-1:0] s_axis_tuser;
  logic [NUM_MACS-1:0] mac_tvalid;
  logic [NUM_MACS-1:0] mac_tready;
  logic [NUM_MACS*64-1:0] mac_tdata;
  logic [NUM_MACS*8-1:0] mac_tkeep;
  logic [NUM_MACS-1:0] mac_tlast;
  logic preempt_hold;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic out_of_reset = 1'b0;
  logic backpressure = 1'b0;
  int errors = 0;
  int unknown_controls = 0;  // cycles with an unknown control output

  // Expected beats per MAC, in order
  logic [63:0] expected_data[NUM_MACS][MAX_BEATS];
  logic [7:0] expected_keep[NUM_MACS][MAX_BEATS];
  logic expected_last[NUM_MACS][MAX_BEATS];
  int expected_count[NUM_MACS];
  int received_count[NUM_MACS];
  int sent_frames[NUM_CLASSES];
  int mismatched_frames[NUM_CLASSES];
  logic [63:0] access_time;  // time_ns in the cycle that completed the last APB access
  int watched_beat = -1;  // express beat whose time_ns is kept
  logic [63:0] watched_time;
  logic [NUM_MACS-1:0] stalled = '0;
  logic [63:0] stalled_data[NUM_MACS];

  always #(PERIOD / 2) clk = !clk;

  // Bridge time runs at 15.625 ns a cycle, rounded down to whole nanoseconds.
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    #1 time_ns = START_TIME + (cycle_count * 125) / 8;
  end

  mlw_tas u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .time_ns                  (time_ns),
      .s_axis_tvalid            (s_axis_tvalid),
      .s_axis_tready            (s_axis_tready),
      .s_axis_tdata             (s_axis_tdata),
      .s_axis_tkeep             (s_axis_tkeep),
      .s_axis_tlast             (s_axis_tlast),
      .s_axis_tuser             (s_axis_tuser),
      .m_axis_express_tvalid    (mac_tvalid[EXPRESS]),
      .m_axis_express_tready    (mac_tready[EXPRESS]),
      .m_axis_express_tdata     (mac_tdata[EXPRESS*64+:64]),
      .m_axis_express_tkeep     (mac_tkeep[EXPRESS*8+:8]),
      .m_axis_express_tlast     (mac_tlast[EXPRESS]),
      .m_axis_preemptable_tvalid(mac_tvalid[PREEMPTABLE]),
      .m_axis_preemptable_tready(mac_tready[PREEMPTABLE]),
      .m_axis_preemptable_tdata (mac_tdata[PREEMPTABLE*64+:64]),
      .m_axis_preemptable_tkeep (mac_tkeep[PREEMPTABLE*8+:8]),
      .m_axis_preemptable_tlast (mac_tlast[PREEMPTABLE]),
      .preempt_hold             (preempt_hold),
      .psel                     (psel),
      .penable                  (penable),
      .pwrite                   (pwrite),
      .paddr                    (paddr),
      .pwdata                   (pwdata),
      .prdata                   (prdata),
      .pready                   (pready),
      .pslverr                  (pslverr)
  );

  function automatic logic [63:0] beat_data(int frame, int beat);
    return {16'h7a5e, 8'(frame), 8'(beat), 16'h0ddb, 8'(frame), 8'(beat)};
  endfunction

  function automatic logic [7:0] beat_keep(int bytes, int beat);
    int left;
    left = bytes - 8 * beat;
    return (left >= 8) ? 8'hff : 8'((1 << left) - 1);
  endfunction

  // Icarus 13 reports every concatenation as unknown to $isunknown, so these checks use the XOR
  // reduction, which is X exactly when some bit is X or Z.
  task automatic check_controls(string phase);
    if ((^{s_axis_tready, mac_tvalid, mac_tlast, preempt_hold, pready, pslverr}) === 1'bx) begin
      if (unknown_controls < 10) begin
        $display("ERROR %0t %s: tready %b tvalid %b tlast %b preempt_hold %b pready %b pslverr %b",
                 $time, phase, s_axis_tready, mac_tvalid, mac_tlast, preempt_hold, pready, pslverr);
      end
      errors++;
      unknown_controls++;
    end
  endtask

  task automatic check_quiet(string phase);
    check_controls(phase);
    if (s_axis_tready !== '0 || mac_tvalid !== '0 || preempt_hold !== 1'b0 || pready !== 1'b0) begin
      $display("ERROR %0t %s: tready %b tvalid %b preempt_hold %b pready %b, all must be low",
               $time, phase, s_axis_tready, mac_tvalid, preempt_hold, pready);
      errors++;
    end
  endtask

  // Inputs change one step after the rising edge, and outputs are sampled at the falling edge,
  // where the netlist has settled, so nothing races the zero-delay cell models.
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic expect_frame(int mac, int frame, int bytes);
    for (int beat = 0; beat * 8 < bytes; beat++) begin
      expected_data[mac][expected_count[mac]] = beat_data(frame, beat);
      expected_keep[mac][expected_count[mac]] = beat_keep(bytes, beat);
      expected_last[mac][expected_count[mac]] = ((beat + 1) * 8 >= bytes);
      expected_count[mac]++;
    end
  endtask

  task automatic send_frame(int class_index, int frame, int bytes, int length);
    int   beats;
    logic taken;
    int   cycles;
    beats = (bytes + 7) / 8;
    for (int beat = 0; beat < beats; beat++) begin
      taken = 1'b0;
      cycles = 0;
      s_axis_tvalid[class_index] = 1'b1;
      s_axis_tdata[class_index*64+:64] = beat_data(frame, beat);
      s_axis_tkeep[class_index*8+:8] = beat_keep(bytes, beat);
      s_axis_tlast[class_index] = (beat == beats - 1);
      s_axis_tuser[class_index*LENGTH_W+:LENGTH_W] = LENGTH_W'(length);
      while (!taken) begin
        @(negedge clk);
        taken = (s_axis_tready[class_index] === 1'b1);
        next_cycle();
        if (++cycles > WAIT_LIMIT) begin
          $display("FAIL gate-level check, class %0d never took beat %0d of frame %0d",
                   class_index, beat, frame);
          $finish;
        end
      end
    end
    s_axis_tvalid[class_index] = 1'b0;
    s_axis_tlast[class_index]  = 1'b0;
    sent_frames[class_index]++;
  endtask

  task automatic apb_access(logic write, logic [15:0] address, logic [31:0] write_data,
                            output logic [31:0] read_data, output logic error);
    int   cycles;
    logic done;
    cycles = 0;
    done = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write_data;
    next_cycle();
    penable = 1'b1;
    while (!done) begin
      @(negedge clk);
      done = (pready === 1'b1);
      if (!done && pready !== 1'b0) begin
        $display("ERROR %0t: pready %b in the access phase", $time, pready);
        errors++;
      end
      read_data = prdata;
      access_time = time_ns;
      error = pslverr;
      cycles++;
      next_cycle();
      if (cycles > 16) begin
        $display("FAIL gate-level check, APB access to %h never completed", address);
        $finish;
      end
    end
    if (cycles != 2) begin
      $display("ERROR APB access to %h took %0d access cycles, not 2", address, cycles);
      errors++;
    end
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_check_read(logic [15:0] address, logic [31:0] expected, logic expected_error,
                                string name);
    logic [31:0] read_data;
    logic error;
    apb_access(1'b0, address, '0, read_data, error);
    if (read_data !== expected || error !== expected_error) begin
      $display("ERROR read of %s at %h: data %h pslverr %b, expected %h and %b", name, address,
               read_data, error, expected, expected_error);
      errors++;
    end
  endtask

  task automatic apb_check_write(logic [15:0] address, logic [31:0] data, string name);
    logic [31:0] read_data;
    logic error;
    apb_access(1'b1, address, data, read_data, error);
    if (error !== 1'b0) begin
      $display("ERROR write of %s at %h gave pslverr %b", name, address, error);
      errors++;
    end
  endtask

  task automatic wait_for_frames();
    int cycles;
    cycles = 0;
    while (received_count[EXPRESS] != expected_count[EXPRESS]
           || received_count[PREEMPTABLE] != expected_count[PREEMPTABLE]) begin
      next_cycle();
      if (++cycles > WAIT_LIMIT) begin
        $display("FAIL gate-level check, express MAC took %0d of %0d beats, preemptable %0d of %0d",
                 received_count[EXPRESS], expected_count[EXPRESS], received_count[PREEMPTABLE],
                 expected_count[PREEMPTABLE]);
        $finish;
      end
    end
  endtask

  task automatic wait_for_switch();
    logic [31:0] read_data;
    logic error;
    int polls;
    polls = 0;
    read_data = 32'd1;
    while (read_data !== 32'd0) begin
      apb_access(1'b0, CONFIG_CHANGE_ADDRESS, '0, read_data, error);
      if (++polls > 1000) begin
        $display("FAIL gate-level check, CONFIG_CHANGE still reads %h", read_data);
        $finish;
      end
    end
  endtask

  // STIMULUS
  initial begin
    logic [31:0] read_data;
    logic error;
    logic [63:0] change_time;
    longint window_offset;

    rst_n = 1'b1;
    time_ns = START_TIME;
    s_axis_tvalid = '0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = '0;
    s_axis_tuser = '0;
    mac_tready = '1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    for (int mac = 0; mac < NUM_MACS; mac++) begin
      expected_count[mac] = 0;
      received_count[mac] = 0;
    end
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      sent_frames[class_index] = 0;
      mismatched_frames[class_index] = 0;
    end

    // Every flop starts at X, which the outputs must show before the first reset.
    repeat (2) next_cycle();
    if ((^{s_axis_tready, mac_tvalid, preempt_hold, pready}) !== 1'bx) begin
      $display("ERROR the controls are known before reset, so the netlist did not start from X");
      errors++;
    end

    // The asynchronous reset must settle every control output and hold the ports quiet. The block
    // counts as in reset until the third rising edge after rst_n rises.
    rst_n = 1'b0;
    repeat (4) begin
      @(negedge clk) check_quiet("in reset");
      next_cycle();
    end
    rst_n = 1'b1;
    repeat (3) begin
      @(negedge clk) check_quiet("leaving reset");
      next_cycle();
    end
    out_of_reset = 1'b1;

    // Frame 1 (100 bytes) is offered and an ID read starts in the first cycle after
    // reset. With no oper list every gate is open, so the frame starts at once and its first beat
    // is offered on the express MAC in the next cycle. That MAC is ready every other cycle.
    expect_frame(EXPRESS, 1, 100);
    backpressure = 1'b1;
    fork
      send_frame(EXPRESS_CLASS, 1, 100, 100);
      apb_check_read(ID_ADDRESS, ID_VALUE, 1'b0, "ID");
      begin
        next_cycle();
        @(negedge clk);
        if (mac_tvalid !== 2'b01) begin
          $display("ERROR tvalid %b in the second cycle after reset, express only expected",
                   mac_tvalid);
          errors++;
        end
      end
    join
    wait_for_frames();
    backpressure = 1'b0;
    apb_check_read(BUILD_ADDRESS, BUILD_VALUE, 1'b0, "BUILD");

    // Frame 2 (61 bytes) leaves on the preemptable MAC once its class is preemptable.
    apb_check_write(FRAME_PREEMPTION_ADDRESS, PREEMPTION_VALUE, "FRAME_PREEMPTION");
    expect_frame(PREEMPTABLE, 2, 61);
    send_frame(PREEMPTABLE_CLASS, 2, 61, 61);
    wait_for_frames();

    // Frame 3 (48 bytes of an express class, with a tuser length of 40) is sent as its beats say and
    // counted as a length mismatch.
    expect_frame(EXPRESS, 3, 48);
    send_frame(MISMATCH_CLASS, 3, 48, 40);
    mismatched_frames[MISMATCH_CLASS]++;
    wait_for_frames();

    // Counters and status
    repeat (20) next_cycle();
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      logic [15:0] offset;
      string suffix;
      offset = 16'(class_index * 16);
      suffix = $sformatf("[%0d]", class_index);
      apb_check_read(TX_FRAMES_ADDRESS + offset, 32'(sent_frames[class_index]), 1'b0, {
                     "TX_FRAMES", suffix});
      apb_check_read(GUARD_BAND_WAITS_ADDRESS + offset, 32'd0, 1'b0, {"GUARD_BAND_WAITS", suffix});
      apb_check_read(LENGTH_MISMATCH_ADDRESS + offset, 32'(mismatched_frames[class_index]), 1'b0, {
                     "LENGTH_MISMATCH", suffix});
    end
    apb_check_read(FRAME_PREEMPTION_ADDRESS, PREEMPTION_VALUE, 1'b0, "FRAME_PREEMPTION");
    apb_check_read(STATUS_ADDRESS, 32'd0, 1'b0, "STATUS");

    // A two-entry list from base time 0 takes over at the next cycle start after the
    // CONFIG_CHANGE write.
    apb_check_write(ADMIN_GATES_ADDRESS, OPEN_GATES, "ADMIN_GATES[0]");
    apb_check_write(ADMIN_INTERVAL_ADDRESS, 32'(OPEN_INTERVAL), "ADMIN_INTERVAL[0]");
    apb_check_write(ADMIN_GATES_ADDRESS + 16'h0008, 32'd0, "ADMIN_GATES[1]");
    apb_check_write(ADMIN_INTERVAL_ADDRESS + 16'h0008, 32'(CLOSED_INTERVAL), "ADMIN_INTERVAL[1]");
    apb_check_write(ADMIN_BASE_TIME_ADDRESS, 32'd0, "ADMIN_BASE_TIME");
    apb_check_write(ADMIN_BASE_TIME_ADDRESS + 16'h0004, 32'd0, "ADMIN_BASE_TIME");
    apb_check_write(ADMIN_CYCLE_TIME_ADDRESS, 32'(CYCLE_TIME), "ADMIN_CYCLE_TIME");
    apb_check_write(ADMIN_LIST_LENGTH_ADDRESS, 32'd2, "ADMIN_LIST_LENGTH");
    apb_check_write(CONTROL_ADDRESS, 32'd1, "CONTROL");
    apb_check_write(CONFIG_CHANGE_ADDRESS, 32'd1, "CONFIG_CHANGE");
    change_time = access_time + CYCLE_TIME - (access_time % CYCLE_TIME);
    if (access_time % CYCLE_TIME == 0) change_time = access_time;
    wait_for_switch();
    apb_check_read(STATUS_ADDRESS, 32'd1, 1'b0, "STATUS bit 0");
    apb_check_read(CONFIG_CHANGE_TIME_ADDRESS, change_time[31:0], 1'b0, "CONFIG_CHANGE_TIME");
    apb_check_read(CONFIG_CHANGE_TIME_ADDRESS + 16'h0004, change_time[63:32], 1'b0,
                   "CONFIG_CHANGE_TIME");
    apb_check_read(OPER_CYCLE_TIME_ADDRESS, 32'(CYCLE_TIME), 1'b0, "OPER_CYCLE_TIME");
    apb_check_read(OPER_LIST_LENGTH_ADDRESS, 32'd2, 1'b0, "OPER_LIST_LENGTH");
    apb_check_read(OPER_GATES_ADDRESS, OPEN_GATES, 1'b0, "OPER_GATES[0]");
    apb_check_read(OPER_INTERVAL_ADDRESS + 16'h0008, 32'(CLOSED_INTERVAL), 1'b0,
                   "OPER_INTERVAL[1]");

    // Frame 4 waits for an open window with room for its wire time. Frame 5, of a class that the
    // list never opens, waits until gate enable is cleared, which drops the oper list.
    watched_beat = expected_count[EXPRESS];
    expect_frame(EXPRESS, 4, SCHEDULED_BYTES);
    expect_frame(PREEMPTABLE, 5, 64);
    fork
      send_frame(EXPRESS_CLASS, 4, SCHEDULED_BYTES, SCHEDULED_BYTES);
      send_frame(PREEMPTABLE_CLASS, 5, 64, 64);
      begin
        repeat (2 * CYCLE_TIME / 15) next_cycle();
        if (received_count[PREEMPTABLE] != expected_count[PREEMPTABLE] - 8) begin
          $display("ERROR a frame of a class that the list keeps closed was sent");
          errors++;
        end
        apb_check_write(CONTROL_ADDRESS, 32'd0, "CONTROL");
      end
    join
    wait_for_frames();
    window_offset = (watched_time - change_time) % CYCLE_TIME;
    if (window_offset < WINDOW_LAG || window_offset > OPEN_INTERVAL - SCHEDULED_WIRE_TIME + WINDOW_LAG)
    begin
      $display("ERROR frame 4 started %0d ns into the list cycle, outside its window",
               window_offset);
      errors++;
    end
    apb_check_read(STATUS_ADDRESS, 32'd0, 1'b0, "STATUS");

    apb_check_read(UNMAPPED_ADDRESS, '0, 1'b1, "an unmapped address");
    apb_access(1'b1, ID_ADDRESS, 32'h0, read_data, error);
    if (error !== 1'b1) begin
      $display("ERROR a write to ID gave pslverr %b", error);
      errors++;
    end
    repeat (20) next_cycle();

    for (int mac = 0; mac < NUM_MACS; mac++) begin
      if (received_count[mac] != expected_count[mac]) begin
        $display("ERROR MAC %0d took %0d of %0d beats", mac, received_count[mac],
                 expected_count[mac]);
        errors++;
      end
    end
    if (unknown_controls > 10) begin
      $display("ERROR %0d cycles in all with an unknown control output", unknown_controls);
    end
    if (errors == 0) begin
      $display("PASS gate-level reset and frames on both MACs");
    end else begin
      $display("FAIL gate-level check, %0d errors", errors);
    end
    $finish;
  end

  // BACKPRESSURE
  always @(posedge clk) begin
    #1 mac_tready[EXPRESS] = backpressure ? !mac_tready[EXPRESS] : 1'b1;
  end

  // MAC CHECK
  // Beats are taken at the rising edge that follows a falling edge with tvalid and tready high.
  always @(negedge clk) begin
    if (out_of_reset) begin
      check_controls("after reset");
      if (preempt_hold !== 1'b0) begin
        $display("ERROR %0t: preempt_hold %b without an oper list", $time, preempt_hold);
        errors++;
      end
      for (int mac = 0; mac < NUM_MACS; mac++) begin
        if (mac_tvalid[mac] === 1'b1) begin
          if ((^{mac_tkeep[mac*8+:8], mac_tlast[mac]}) === 1'bx) begin
            $display("ERROR %0t MAC %0d: tkeep %b tlast %b with tvalid high", $time, mac,
                     mac_tkeep[mac*8+:8], mac_tlast[mac]);
            errors++;
          end
          if (stalled[mac] && mac_tdata[mac*64+:64] !== stalled_data[mac]) begin
            $display("ERROR %0t MAC %0d: tdata changed under backpressure", $time, mac);
            errors++;
          end
        end else if (stalled[mac]) begin
          $display("ERROR %0t MAC %0d: tvalid fell before the beat was taken", $time, mac);
          errors++;
        end
        stalled[mac] = (mac_tvalid[mac] === 1'b1 && mac_tready[mac] !== 1'b1);
        stalled_data[mac] = mac_tdata[mac*64+:64];
        if (mac_tvalid[mac] === 1'b1 && mac_tready[mac] === 1'b1) begin
          check_beat(mac);
        end
      end
    end
  end

  task automatic check_beat(int mac);
    int index;
    logic [63:0] mask;
    index = received_count[mac];
    if (mac == EXPRESS && index == watched_beat) watched_time = time_ns;
    if (index >= expected_count[mac]) begin
      $display("ERROR %0t: MAC %0d took a beat that no frame owes it", $time, mac);
      errors++;
    end else begin
      for (int lane = 0; lane < 8; lane++) begin
        mask[lane*8+:8] = {8{expected_keep[mac][index][lane]}};
      end
      if (((mac_tdata[mac*64+:64] ^ expected_data[mac][index]) & mask) !== '0
          || mac_tkeep[mac*8+:8] !== expected_keep[mac][index]
          || mac_tlast[mac] !== expected_last[mac][index]) begin
        $display("ERROR MAC %0d beat %0d: data %h keep %h last %b, expected %h %h %b", mac, index,
                 mac_tdata[mac*64+:64], mac_tkeep[mac*8+:8], mac_tlast[mac],
                 expected_data[mac][index], expected_keep[mac][index], expected_last[mac][index]);
        errors++;
      end
    end
    received_count[mac]++;
  endtask

endmodule
