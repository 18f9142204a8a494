// Gate-level check of the small build: reset from X, then a unicast and a multicast frame and APB.
`timescale 1ns / 1ps
module mlw_tm_gls_tb;

  localparam int NUM_PORTS = 4;
  localparam int NUM_CELLS = 32;
  localparam int TUSER_W = 1 + NUM_PORTS;
  localparam int MAX_BEATS = 64;
  localparam int WAIT_LIMIT = 2000;
  localparam real PERIOD = 15.625;

  // Register addresses
  localparam logic [15:0] ID_ADDRESS = 16'h0000;
  localparam logic [15:0] FREE_CELLS_ADDRESS = 16'h0010;
  localparam logic [15:0] FREE_ENTRIES_ADDRESS = 16'h0014;
  localparam logic [15:0] RX_FRAMES_ADDRESS = 16'h2000;
  localparam logic [15:0] TX_FRAMES_ADDRESS = 16'h2004;
  localparam logic [15:0] UNMAPPED_ADDRESS = 16'h3000;
  localparam logic [31:0] ID_VALUE = 32'h4d4c_5701;

  logic clk = 1'b0;
  logic rst_n;

  logic [NUM_PORTS-1:0] s_axis_tvalid;
  logic [NUM_PORTS-1:0] s_axis_tready;
  logic [NUM_PORTS*64-1:0] s_axis_tdata;
  logic [NUM_PORTS*8-1:0] s_axis_tkeep;
  logic [NUM_PORTS-1:0] s_axis_tlast;
  logic [NUM_PORTS*TUSER_W-1:0] s_axis_tuser;
  logic [NUM_PORTS-1:0] m_axis_tvalid;
  logic [NUM_PORTS-1:0] m_axis_tready;
  logic [NUM_PORTS*64-1:0] m_axis_tdata;
  logic [NUM_PORTS*8-1:0] m_axis_tkeep;
  logic [NUM_PORTS-1:0] m_axis_tlast;
  logic [NUM_PORTS-1:0] egress_pause;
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

  // Expected beats per egress port, in order
  logic [63:0] expected_data[NUM_PORTS][MAX_BEATS];
  logic [7:0] expected_keep[NUM_PORTS][MAX_BEATS];
  logic expected_last[NUM_PORTS][MAX_BEATS];
  int expected_count[NUM_PORTS];
  int received_count[NUM_PORTS];
  logic [NUM_PORTS-1:0] stalled = '0;
  logic [63:0] stalled_data[NUM_PORTS];

  always #(PERIOD / 2) clk = !clk;

  mlw_tm u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .egress_pause (egress_pause),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  function automatic logic [63:0] beat_data(int frame, int beat);
    return {16'h600d, 8'(frame), 8'(beat), 16'hf00d, 8'(frame), 8'(beat)};
  endfunction

  function automatic logic [7:0] beat_keep(int bytes, int beat);
    int left;
    left = bytes - 8 * beat;
    return (left >= 8) ? 8'hff : 8'((1 << left) - 1);
  endfunction

  // Icarus 13 reports every concatenation as unknown to $isunknown, so these checks use the XOR
  // reduction, which is X exactly when some bit is X or Z.
  task automatic check_controls(string phase);
    if ((^{s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr}) === 1'bx) begin
      $display("ERROR %0t %s: tready %b tvalid %b tlast %b pready %b pslverr %b", $time, phase,
               s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr);
      errors++;
    end
  endtask

  task automatic check_quiet(string phase);
    check_controls(phase);
    if (s_axis_tready !== '0 || m_axis_tvalid !== '0 || pready !== 1'b0) begin
      $display("ERROR %0t %s: tready %b tvalid %b pready %b, all must be low", $time, phase,
               s_axis_tready, m_axis_tvalid, pready);
      errors++;
    end
  endtask

  // Inputs change one step after the rising edge, and outputs are sampled at the falling edge,
  // where the netlist has settled, so nothing races the zero-delay cell models.
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic expect_frame(int port, int frame, int bytes);
    for (int beat = 0; beat * 8 < bytes; beat++) begin
      expected_data[port][expected_count[port]] = beat_data(frame, beat);
      expected_keep[port][expected_count[port]] = beat_keep(bytes, beat);
      expected_last[port][expected_count[port]] = ((beat + 1) * 8 >= bytes);
      expected_count[port]++;
    end
  endtask

  task automatic send_frame(int port, int frame, int bytes, logic [TUSER_W-1:0] user);
    int   beats;
    logic taken;
    int   cycles;
    beats = (bytes + 7) / 8;
    for (int beat = 0; beat < beats; beat++) begin
      taken = 1'b0;
      cycles = 0;
      s_axis_tvalid[port] = 1'b1;
      s_axis_tdata[port*64+:64] = beat_data(frame, beat);
      s_axis_tkeep[port*8+:8] = beat_keep(bytes, beat);
      s_axis_tlast[port] = (beat == beats - 1);
      s_axis_tuser[port*TUSER_W+:TUSER_W] = user;
      while (!taken) begin
        @(negedge clk);
        taken = (s_axis_tready[port] === 1'b1);
        next_cycle();
        if (++cycles > WAIT_LIMIT) begin
          $display("FAIL gate-level check, port %0d never took beat %0d of frame %0d", port, beat,
                   frame);
          $finish;
        end
      end
    end
    s_axis_tvalid[port] = 1'b0;
    s_axis_tlast[port]  = 1'b0;
  endtask

  `include "mlw_gls_apb_tasks.svh"

  task automatic wait_for_frames();
    int cycles;
    cycles = 0;
    while (received_count[1] != expected_count[1] || received_count[3] != expected_count[3]) begin
      next_cycle();
      if (++cycles > WAIT_LIMIT) begin
        $display("FAIL gate-level check, port 1 sent %0d of %0d beats, port 3 %0d of %0d",
                 received_count[1], expected_count[1], received_count[3], expected_count[3]);
        $finish;
      end
    end
  endtask

  // STIMULUS
  initial begin
    logic [31:0] read_data;
    logic error;

    rst_n = 1'b1;
    s_axis_tvalid = '0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = '0;
    s_axis_tuser = '0;
    m_axis_tready = '1;
    egress_pause = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      expected_count[port] = 0;
      received_count[port] = 0;
    end

    // Every flop starts at X, which the outputs must show before the first reset.
    repeat (2) next_cycle();
    if ((^{s_axis_tready, m_axis_tvalid, pready}) !== 1'bx) begin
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

    // Frame 1 (64 bytes of class 0 from port 0 to port 1) and an ID read both start in the first
    // cycle after reset, in which every port must take a first beat.
    expect_frame(1, 1, 64);
    fork
      send_frame(0, 1, 64, TUSER_W'(5'b0_0010));
      apb_check_read(ID_ADDRESS, ID_VALUE, 1'b0, "ID");
      begin
        @(negedge clk);
        if (s_axis_tready !== '1) begin
          $display("ERROR tready %b in the first cycle after reset", s_axis_tready);
          errors++;
        end
      end
    join
    wait_for_frames();

    // Frame 2: 150 bytes of the protected class from port 2 to ports 1 and 3, three cells with a
    // short last beat, and port 3 ready only every other cycle
    expect_frame(1, 2, 150);
    expect_frame(3, 2, 150);
    backpressure = 1'b1;
    send_frame(2, 2, 150, TUSER_W'(5'b1_1010));
    wait_for_frames();
    backpressure = 1'b0;

    // Counters, and the pool back to full once the cells have been released
    repeat (100) next_cycle();
    apb_check_read(RX_FRAMES_ADDRESS, 32'd1, 1'b0, "RX_FRAMES[0]");
    apb_check_read(RX_FRAMES_ADDRESS + 16'h0040, 32'd1, 1'b0, "RX_FRAMES[2]");
    apb_check_read(TX_FRAMES_ADDRESS + 16'h0020, 32'd2, 1'b0, "TX_FRAMES[1]");
    apb_check_read(TX_FRAMES_ADDRESS + 16'h0060, 32'd1, 1'b0, "TX_FRAMES[3]");
    apb_check_read(FREE_CELLS_ADDRESS, 32'(NUM_CELLS), 1'b0, "FREE_CELLS");
    apb_check_read(FREE_ENTRIES_ADDRESS, 32'(NUM_CELLS), 1'b0, "FREE_ENTRIES");
    apb_check_read(UNMAPPED_ADDRESS, '0, 1'b1, "an unmapped address");
    apb_access(1'b1, ID_ADDRESS, 32'h0, read_data, error);
    if (error !== 1'b1) begin
      $display("ERROR a write to ID gave pslverr %b", error);
      errors++;
    end
    apb_check_read(ID_ADDRESS, ID_VALUE, 1'b0, "ID after the write");
    repeat (20) next_cycle();

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (received_count[port] != expected_count[port]) begin
        $display("ERROR port %0d sent %0d of %0d beats", port, received_count[port],
                 expected_count[port]);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS gate-level reset, two frames and APB");
    end else begin
      $display("FAIL gate-level check, %0d errors", errors);
    end
    $finish;
  end

  // BACKPRESSURE
  always @(posedge clk) begin
    #1 m_axis_tready[3] = backpressure ? !m_axis_tready[3] : 1'b1;
  end

  // EGRESS CHECK
  // Beats are taken at the rising edge that follows a falling edge with tvalid and tready high.
  always @(negedge clk) begin
    if (out_of_reset) begin
      check_controls("after reset");
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (m_axis_tvalid[port] === 1'b1) begin
          if ((^{m_axis_tkeep[port*8+:8], m_axis_tlast[port]}) === 1'bx) begin
            $display("ERROR %0t port %0d: tkeep %b tlast %b with tvalid high", $time, port,
                     m_axis_tkeep[port*8+:8], m_axis_tlast[port]);
            errors++;
          end
          if (stalled[port] && m_axis_tdata[port*64+:64] !== stalled_data[port]) begin
            $display("ERROR %0t port %0d: tdata changed under backpressure", $time, port);
            errors++;
          end
        end else if (stalled[port]) begin
          $display("ERROR %0t port %0d: tvalid fell before the beat was taken", $time, port);
          errors++;
        end
        stalled[port] = (m_axis_tvalid[port] === 1'b1 && m_axis_tready[port] !== 1'b1);
        stalled_data[port] = m_axis_tdata[port*64+:64];
        if (m_axis_tvalid[port] === 1'b1 && m_axis_tready[port] === 1'b1) begin
          check_beat(port);
        end
      end
    end
  end

  task automatic check_beat(int port);
    int index;
    logic [63:0] mask;
    index = received_count[port];
    if (index >= expected_count[port]) begin
      $display("ERROR %0t: port %0d sent a beat that no frame owes it", $time, port);
      errors++;
    end else begin
      for (int lane = 0; lane < 8; lane++) begin
        mask[lane*8+:8] = {8{expected_keep[port][index][lane]}};
      end
      if (((m_axis_tdata[port*64+:64] ^ expected_data[port][index]) & mask) !== '0
          || m_axis_tkeep[port*8+:8] !== expected_keep[port][index]
          || m_axis_tlast[port] !== expected_last[port][index]) begin
        $display("ERROR port %0d beat %0d: data %h keep %h last %b, expected %h %h %b", port,
                 index, m_axis_tdata[port*64+:64], m_axis_tkeep[port*8+:8], m_axis_tlast[port],
                 expected_data[port][index], expected_keep[port][index],
                 expected_last[port][index]);
        errors++;
      end
    end
    received_count[port]++;
  endtask

endmodule
