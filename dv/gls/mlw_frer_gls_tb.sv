// Gate-level check of the replication engine: reset from X, then generate, recover and pass frames.
`timescale 1ns / 1ps

// The laid-out build is mlw_frer at fewer ports, so the top and its port count can be set.
`ifndef MLW_GLS_FRER_TOP
`define MLW_GLS_FRER_TOP mlw_frer_v16
`endif

module mlw_frer_gls_tb #(
    parameter int NUM_PORTS = 16
);

  localparam int USER_W = 19;
  localparam int STREAM_W = 5;
  localparam int TUSER_W = USER_W + 1 + STREAM_W;
  localparam int MAX_BYTES = 256;
  localparam int MAX_BEATS = 64;
  localparam int WAIT_LIMIT = 2000;
  localparam real PERIOD = 15.625;

  // Register addresses
  localparam logic [15:0] ID_ADDRESS = 16'h0000;
  localparam logic [15:0] BUILD_ADDRESS = 16'h0004;
  localparam logic [15:0] UNMAPPED_ADDRESS = 16'h3000;
  localparam logic [15:0] STREAM_CONTROL_OFFSET = 16'h0100;
  localparam logic [15:0] GEN_SEQ_OFFSET = 16'h0104;
  localparam logic [15:0] RECOVERY_OFFSET = 16'h0108;
  localparam logic [15:0] PASSED_OFFSET = 16'h010c;
  localparam logic [15:0] DISCARDED_OFFSET = 16'h0110;
  localparam logic [15:0] TAGLESS_OFFSET = 16'h0120;
  localparam logic [15:0] GENERATED_OFFSET = 16'h0128;
  localparam logic [31:0] ID_VALUE = 32'h4d4c_5702;
  localparam logic [31:0] BUILD_VALUE = {8'd0, 8'(USER_W), 8'd32, 8'(NUM_PORTS)};

  // Streams and their STREAM_CONTROL values, history length 32 and no timeout
  localparam int GENERATE_STREAM = 5;
  localparam int RECOVER_STREAM = 7;
  localparam logic [31:0] GENERATE_CONTROL = 32'h0000_2001;
  localparam logic [31:0] RECOVER_STRIP_CONTROL = 32'h0000_2003;
  localparam logic [15:0] FIRST_SEQUENCE = 16'hbeef;
  localparam logic [15:0] RECEIVED_SEQUENCE = 16'h0042;

  // Ports of the four frames (0, 3, 9 and 10 at 16 ports)
  localparam int PASS_PORT = 0;
  localparam int GENERATE_PORT = 3 % NUM_PORTS;
  localparam int RECOVER_PORT = 9 % NUM_PORTS;
  localparam int DUPLICATE_PORT = 10 % NUM_PORTS;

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
  logic [NUM_PORTS*TUSER_W-1:0] m_axis_tuser;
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

  // Frame bytes per port, in and expected out
  logic [7:0] input_bytes[NUM_PORTS][MAX_BYTES];
  logic [7:0] output_bytes[NUM_PORTS][MAX_BYTES];

  // Expected beats per output port, in order
  logic [63:0] expected_data[NUM_PORTS][MAX_BEATS];
  logic [7:0] expected_keep[NUM_PORTS][MAX_BEATS];
  logic expected_last[NUM_PORTS][MAX_BEATS];
  logic [TUSER_W-1:0] expected_user[NUM_PORTS][MAX_BEATS];
  int expected_count[NUM_PORTS];
  int received_count[NUM_PORTS];
  logic [NUM_PORTS-1:0] stalled = '0;
  logic [63:0] stalled_data[NUM_PORTS];

  always #(PERIOD / 2) clk = !clk;

  `MLW_GLS_FRER_TOP u_dut (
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
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  function automatic logic [TUSER_W-1:0] stream_user(logic [USER_W-1:0] user, logic valid,
                                                     int stream);
    return {user, valid, STREAM_W'(stream)};
  endfunction

  // Icarus 13 reports every concatenation as unknown to $isunknown, so these checks use the XOR
  // reduction, which is X exactly when some bit is X or Z.
  task automatic check_controls(string phase);
    if ((^{s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr}) === 1'bx) begin
      if (unknown_controls < 10) begin
        $display("ERROR %0t %s: tready %b tvalid %b tlast %b pready %b pslverr %b", $time, phase,
                 s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr);
      end
      errors++;
      unknown_controls++;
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

  task automatic fill_frame(int port, int frame, int length);
    for (int index = 0; index < length; index++) begin
      input_bytes[port][index] = 8'(frame * 16 + index);
    end
    input_bytes[port][12] = 8'h08;
    input_bytes[port][13] = 8'h00;
  endtask

  task automatic expect_frame(int port, int length, logic [TUSER_W-1:0] user);
    for (int beat = 0; beat * 8 < length; beat++) begin
      for (int lane = 0; lane < 8; lane++) begin
        expected_data[port][expected_count[port]][lane*8+:8] = output_bytes[port][beat*8+lane];
        expected_keep[port][expected_count[port]][lane] = (beat * 8 + lane < length);
      end
      expected_last[port][expected_count[port]] = ((beat + 1) * 8 >= length);
      expected_user[port][expected_count[port]] = user;
      expected_count[port]++;
    end
  endtask

  task automatic send_frame(int port, int length, logic [TUSER_W-1:0] user);
    int   beats;
    logic taken;
    int   cycles;
    beats = (length + 7) / 8;
    for (int beat = 0; beat < beats; beat++) begin
      taken = 1'b0;
      cycles = 0;
      s_axis_tvalid[port] = 1'b1;
      for (int lane = 0; lane < 8; lane++) begin
        s_axis_tdata[port*64+lane*8+:8] = input_bytes[port][beat*8+lane];
        s_axis_tkeep[port*8+lane] = (beat * 8 + lane < length);
      end
      s_axis_tlast[port] = (beat == beats - 1);
      s_axis_tuser[port*TUSER_W+:TUSER_W] = user;
      while (!taken) begin
        @(negedge clk);
        taken = (s_axis_tready[port] === 1'b1);
        next_cycle();
        if (++cycles > WAIT_LIMIT) begin
          $display("FAIL gate-level check, port %0d never took beat %0d", port, beat);
          $finish;
        end
      end
    end
    s_axis_tvalid[port] = 1'b0;
    s_axis_tlast[port]  = 1'b0;
  endtask

  `include "mlw_gls_apb_tasks.svh"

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
    for (int port = 0; port < NUM_PORTS; port++) begin
      while (received_count[port] != expected_count[port]) begin
        next_cycle();
        if (++cycles > WAIT_LIMIT) begin
          $display("FAIL gate-level check, port %0d sent %0d of %0d beats", port,
                   received_count[port], expected_count[port]);
          $finish;
        end
      end
    end
  endtask

  function automatic logic [15:0] stream_address(logic [15:0] offset, int stream);
    return offset + 16'(stream * 'h40);
  endfunction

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

    // A frame outside any stream passes unchanged, and an ID read is served, both
    // starting in the first cycle after reset, in which every port must take a first beat.
    fill_frame(PASS_PORT, 1, 33);
    for (int index = 0; index < 33; index++) begin
      output_bytes[PASS_PORT][index] = input_bytes[PASS_PORT][index];
    end
    expect_frame(PASS_PORT, 33, stream_user(19'h2_a5a5, 1'b0, GENERATE_STREAM));
    fork
      send_frame(PASS_PORT, 33, stream_user(19'h2_a5a5, 1'b0, GENERATE_STREAM));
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
    apb_check_read(BUILD_ADDRESS, BUILD_VALUE, 1'b0, "BUILD");

    // Sequence generation, with the output ready every other cycle
    apb_check_write(stream_address(STREAM_CONTROL_OFFSET, GENERATE_STREAM), GENERATE_CONTROL,
                    "STREAM_CONTROL");
    apb_check_write(stream_address(GEN_SEQ_OFFSET, GENERATE_STREAM), 32'(FIRST_SEQUENCE),
                    "GEN_SEQ");
    fill_frame(GENERATE_PORT, 2, 64);
    for (int index = 0; index < 12; index++) begin
      output_bytes[GENERATE_PORT][index] = input_bytes[GENERATE_PORT][index];
    end
    output_bytes[GENERATE_PORT][12] = 8'hf1;
    output_bytes[GENERATE_PORT][13] = 8'hc1;
    output_bytes[GENERATE_PORT][14] = 8'h00;
    output_bytes[GENERATE_PORT][15] = 8'h00;
    output_bytes[GENERATE_PORT][16] = FIRST_SEQUENCE[15:8];
    output_bytes[GENERATE_PORT][17] = FIRST_SEQUENCE[7:0];
    for (int index = 12; index < 64; index++) begin
      output_bytes[GENERATE_PORT][index+6] = input_bytes[GENERATE_PORT][index];
    end
    expect_frame(GENERATE_PORT, 70, stream_user(19'h1_1234, 1'b1, GENERATE_STREAM));
    backpressure = 1'b1;
    send_frame(GENERATE_PORT, 64, stream_user(19'h1_1234, 1'b1, GENERATE_STREAM));
    wait_for_frames();
    backpressure = 1'b0;

    // Recovery with R-TAG removal: a frame with a VLAN tag passes and is stripped, and its copy
    // on another port is discarded as a duplicate.
    apb_check_write(stream_address(STREAM_CONTROL_OFFSET, RECOVER_STREAM), RECOVER_STRIP_CONTROL,
                    "STREAM_CONTROL");
    fill_frame(RECOVER_PORT, 3, 90);
    input_bytes[RECOVER_PORT][12] = 8'h81;
    input_bytes[RECOVER_PORT][13] = 8'h00;
    input_bytes[RECOVER_PORT][14] = 8'h00;
    input_bytes[RECOVER_PORT][15] = 8'h05;
    input_bytes[RECOVER_PORT][16] = 8'hf1;
    input_bytes[RECOVER_PORT][17] = 8'hc1;
    input_bytes[RECOVER_PORT][18] = 8'h00;
    input_bytes[RECOVER_PORT][19] = 8'h00;
    input_bytes[RECOVER_PORT][20] = RECEIVED_SEQUENCE[15:8];
    input_bytes[RECOVER_PORT][21] = RECEIVED_SEQUENCE[7:0];
    for (int index = 0; index < 90; index++) begin
      input_bytes[DUPLICATE_PORT][index] = input_bytes[RECOVER_PORT][index];
    end
    for (int index = 0; index < 16; index++) begin
      output_bytes[RECOVER_PORT][index] = input_bytes[RECOVER_PORT][index];
    end
    for (int index = 16; index < 84; index++) begin
      output_bytes[RECOVER_PORT][index] = input_bytes[RECOVER_PORT][index+6];
    end
    expect_frame(RECOVER_PORT, 84, stream_user(19'h7_0f0f, 1'b1, RECOVER_STREAM));
    send_frame(RECOVER_PORT, 90, stream_user(19'h7_0f0f, 1'b1, RECOVER_STREAM));
    wait_for_frames();
    send_frame(DUPLICATE_PORT, 90, stream_user(19'h7_0f0f, 1'b1, RECOVER_STREAM));

    // State and counters
    repeat (100) next_cycle();
    apb_check_read(stream_address(GENERATED_OFFSET, GENERATE_STREAM), 32'd1, 1'b0, "GENERATED");
    apb_check_read(stream_address(GEN_SEQ_OFFSET, GENERATE_STREAM), 32'(FIRST_SEQUENCE + 16'd1),
                   1'b0, "GEN_SEQ");
    apb_check_read(stream_address(RECOVERY_OFFSET, RECOVER_STREAM), 32'(RECEIVED_SEQUENCE), 1'b0,
                   "RECOVERY");
    apb_check_read(stream_address(PASSED_OFFSET, RECOVER_STREAM), 32'd1, 1'b0, "PASSED");
    apb_check_read(stream_address(DISCARDED_OFFSET, RECOVER_STREAM), 32'd1, 1'b0, "DISCARDED");
    apb_check_read(stream_address(TAGLESS_OFFSET, RECOVER_STREAM), 32'd0, 1'b0, "TAGLESS");
    apb_check_read(stream_address(STREAM_CONTROL_OFFSET, RECOVER_STREAM), RECOVER_STRIP_CONTROL,
                   1'b0, "STREAM_CONTROL");
    apb_check_read(stream_address(RECOVERY_OFFSET, GENERATE_STREAM + 1), 32'h0001_ffff, 1'b0,
                   "RECOVERY of an idle stream");
    apb_check_read(UNMAPPED_ADDRESS, '0, 1'b1, "an unmapped address");
    apb_access(1'b1, ID_ADDRESS, 32'h0, read_data, error);
    if (error !== 1'b1) begin
      $display("ERROR a write to ID gave pslverr %b", error);
      errors++;
    end
    repeat (20) next_cycle();

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (received_count[port] != expected_count[port]) begin
        $display("ERROR port %0d sent %0d of %0d beats", port, received_count[port],
                 expected_count[port]);
        errors++;
      end
    end
    if (unknown_controls > 10) begin
      $display("ERROR %0d cycles in all with an unknown control output", unknown_controls);
    end
    if (errors == 0) begin
      $display("PASS gate-level reset and generated, recovered and passed frames");
    end else begin
      $display("FAIL gate-level check, %0d errors", errors);
    end
    $finish;
  end

  // BACKPRESSURE
  always @(posedge clk) begin
    #1 m_axis_tready[GENERATE_PORT] = backpressure ? !m_axis_tready[GENERATE_PORT] : 1'b1;
  end

  // OUTPUT CHECK
  // Beats are taken at the rising edge that follows a falling edge with tvalid and tready high.
  always @(negedge clk) begin
    if (out_of_reset) begin
      check_controls("after reset");
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (m_axis_tvalid[port] === 1'b1) begin
          if ((^{m_axis_tkeep[port*8+:8], m_axis_tlast[port], m_axis_tuser[port*TUSER_W+:TUSER_W]})
              === 1'bx) begin
            $display("ERROR %0t port %0d: tkeep %b tlast %b tuser %b with tvalid high", $time,
                     port, m_axis_tkeep[port*8+:8], m_axis_tlast[port],
                     m_axis_tuser[port*TUSER_W+:TUSER_W]);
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
          || m_axis_tlast[port] !== expected_last[port][index]
          || m_axis_tuser[port*TUSER_W+:TUSER_W] !== expected_user[port][index]) begin
        $display("ERROR port %0d beat %0d: data %h keep %h last %b user %h, expected %h %h %b %h",
                 port, index, m_axis_tdata[port*64+:64], m_axis_tkeep[port*8+:8],
                 m_axis_tlast[port], m_axis_tuser[port*TUSER_W+:TUSER_W],
                 expected_data[port][index], expected_keep[port][index],
                 expected_last[port][index], expected_user[port][index]);
        errors++;
      end
    end
    received_count[port]++;
  endtask

endmodule
