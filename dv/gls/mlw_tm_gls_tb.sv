// Gate-level check of the small build: reset from X, then one frame from port 0 to port 1.
`timescale 1ns / 1ps
module mlw_tm_gls_tb;

  localparam int NUM_PORTS = 4;
  localparam int TUSER_W = 1 + NUM_PORTS;
  localparam int BEATS = 8;
  localparam real PERIOD = 15.625;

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
  int errors = 0;
  int received = 0;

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

  function automatic logic [63:0] beat_data(int beat);
    return {32'h600d_0000 + beat, 32'hf00d_0000 + beat};
  endfunction

  task automatic check_controls(string phase);
    // Icarus 13 reports every concatenation as unknown to $isunknown, so the check uses the XOR
    // reduction, which is X exactly when some bit is X or Z.
    if ((^{s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr}) === 1'bx) begin
      $display("ERROR %0t %s: tready %b tvalid %b tlast %b pready %b pslverr %b", $time, phase,
               s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr);
      errors++;
    end
  endtask

  // STIMULUS
  initial begin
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

    // Every flop starts at X, which the outputs must show before the first reset.
    repeat (2) @(posedge clk);
    #1;
    if ((^{s_axis_tready, m_axis_tvalid, pready}) !== 1'bx) begin
      $display("ERROR the controls are known before reset, so the netlist did not start from X");
      errors++;
    end

    // The asynchronous reset must settle every control output.
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 check_controls("in reset");
    @(negedge clk) rst_n = 1'b1;
    repeat (3) @(posedge clk);
    out_of_reset = 1'b1;

    repeat (20) begin
      @(posedge clk);
      #1 check_controls("after reset");
    end

    // One 64-byte frame of class 0 from port 0 to port 1
    for (int beat = 0; beat < BEATS; beat++) begin
      @(negedge clk);
      s_axis_tvalid[0] = 1'b1;
      s_axis_tdata[63:0] = beat_data(beat);
      s_axis_tkeep[7:0] = 8'hff;
      s_axis_tlast[0] = (beat == BEATS - 1);
      s_axis_tuser[TUSER_W-1:0] = TUSER_W'(1 << 1);
      while (s_axis_tready[0] !== 1'b1) @(negedge clk);
      @(posedge clk);
    end
    @(negedge clk) s_axis_tvalid = '0;

    repeat (200) begin
      @(posedge clk);
      #1 check_controls("traffic");
    end

    if (received != BEATS) begin
      $display("ERROR port 1 sent %0d of %0d beats", received, BEATS);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS gate-level reset and one frame");
    end else begin
      $display("FAIL gate-level check, %0d errors", errors);
    end
    $finish;
  end

  // EGRESS CHECK
  always @(posedge clk) begin
    if (out_of_reset && m_axis_tvalid[1] === 1'b1 && m_axis_tready[1]) begin
      if (m_axis_tdata[127:64] !== beat_data(received) || m_axis_tkeep[15:8] !== 8'hff
          || m_axis_tlast[1] !== (received == BEATS - 1)) begin
        $display("ERROR beat %0d: data %h keep %h last %b", received, m_axis_tdata[127:64],
                 m_axis_tkeep[15:8], m_axis_tlast[1]);
        errors++;
      end
      received++;
    end
    if (out_of_reset && (m_axis_tvalid[0] === 1'b1 || m_axis_tvalid[3:2] !== 2'b00)) begin
      $display("ERROR %0t: a copy left on a port that was not a destination", $time);
      errors++;
    end
  end

endmodule
