module mlw_tb_ports
  import mlw_tb_pkg::*;
  import mlw_ref_model_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    parameter realtime CLOCK_PERIOD = 15.625ns,
    localparam int unsigned CLASS_BITS = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int unsigned TUSER_W = CLASS_BITS + NUM_PORTS
) (
    output logic clk,
    input logic rst_n,
    output logic in_reset,
    output int reset_edges,
    input logic armed,
    output longint cycle,
    input logic traffic_enable,
    output logic [NUM_PORTS-1:0] ingress_idle,
    output int ingress_peak[NUM_PORTS],
    output int egress_peak[NUM_PORTS],
    output int stall_peak[NUM_PORTS],

    // INGRESS STREAMS
    output logic [NUM_PORTS-1:0] s_axis_tvalid,
    input logic [NUM_PORTS-1:0] s_axis_tready,
    output logic [NUM_PORTS-1:0][63:0] s_axis_tdata,
    output logic [NUM_PORTS-1:0][7:0] s_axis_tkeep,
    output logic [NUM_PORTS-1:0] s_axis_tlast,
    output logic [NUM_PORTS-1:0][TUSER_W-1:0] s_axis_tuser,

    // EGRESS STREAMS
    input logic [NUM_PORTS-1:0] m_axis_tvalid,
    output logic [NUM_PORTS-1:0] m_axis_tready,
    input logic [NUM_PORTS-1:0][63:0] m_axis_tdata,
    input logic [NUM_PORTS-1:0][7:0] m_axis_tkeep,
    input logic [NUM_PORTS-1:0] m_axis_tlast,

    // APB
    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr
);

  int unused_stall[NUM_PORTS];

  // CLOCK AND RESET STATE
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_edges <= 0;
    else if (reset_edges < 3) reset_edges <= reset_edges + 1;
  end

  // The block counts as in reset until the third rising edge after rst_n rises.
  assign in_reset = !rst_n || reset_edges < 3;

  // PORTS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    mlw_ingress_mac #(
        .NUM_PORTS (NUM_PORTS),
        .CLASS_BITS(CLASS_BITS)
    ) u_ingress_mac (
        .clk(clk),
        .port(p),
        .rst_n(rst_n),
        .enable(traffic_enable),
        .cycle(cycle),
        .idle(ingress_idle[p]),
        .peak_fill(ingress_peak[p]),
        .tvalid(s_axis_tvalid[p]),
        .tready(s_axis_tready[p]),
        .tdata(s_axis_tdata[p]),
        .tkeep(s_axis_tkeep[p]),
        .tlast(s_axis_tlast[p]),
        .tuser(s_axis_tuser[p])
    );

    mlw_ingress_monitor #(
        .NUM_PORTS (NUM_PORTS),
        .CLASS_BITS(CLASS_BITS)
    ) u_ingress_monitor (
        .clk(clk),
        .port(p),
        .rst_n(rst_n),
        .cycle(cycle),
        .tvalid(s_axis_tvalid[p]),
        .tready(s_axis_tready[p]),
        .tdata(s_axis_tdata[p]),
        .tkeep(s_axis_tkeep[p]),
        .tlast(s_axis_tlast[p]),
        .tuser(s_axis_tuser[p])
    );

    mlw_axis_checker #(
        .USER_W(TUSER_W),
        .BLOCK_IS_MASTER(1'b0)
    ) u_ingress_checker (
        .clk(clk),
        .port(p),
        .rst_n(rst_n),
        .in_reset(in_reset),
        .armed(armed),
        .cycle(cycle),
        .tvalid(s_axis_tvalid[p]),
        .tready(s_axis_tready[p]),
        .tdata(s_axis_tdata[p]),
        .tkeep(s_axis_tkeep[p]),
        .tlast(s_axis_tlast[p]),
        .tuser(s_axis_tuser[p]),
        .peak_stall(stall_peak[p])
    );

    mlw_egress_mac u_egress_mac (
        .clk(clk),
        .port(p),
        .rst_n(rst_n),
        .cycle(cycle),
        .tvalid(m_axis_tvalid[p]),
        .tready(m_axis_tready[p]),
        .tkeep(m_axis_tkeep[p]),
        .tlast(m_axis_tlast[p]),
        .peak_fill(egress_peak[p])
    );

    mlw_egress_monitor u_egress_monitor (
        .clk(clk),
        .port(p),
        .rst_n(rst_n),
        .cycle(cycle),
        .tvalid(m_axis_tvalid[p]),
        .tready(m_axis_tready[p]),
        .tdata(m_axis_tdata[p]),
        .tkeep(m_axis_tkeep[p]),
        .tlast(m_axis_tlast[p])
    );

    mlw_axis_checker #(
        .USER_W(1),
        .BLOCK_IS_MASTER(1'b1)
    ) u_egress_checker (
        .clk(clk),
        .port(p),
        .rst_n(rst_n),
        .in_reset(in_reset),
        .armed(armed),
        .cycle(cycle),
        .tvalid(m_axis_tvalid[p]),
        .tready(m_axis_tready[p]),
        .tdata(m_axis_tdata[p]),
        .tkeep(m_axis_tkeep[p]),
        .tlast(m_axis_tlast[p]),
        .tuser(1'b0),
        .peak_stall(unused_stall[p])
    );
  end

  // APB
  mlw_apb_master u_apb (
      .clk(clk),
      .cycle(cycle),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  mlw_apb_checker u_apb_checker (
      .clk(clk),
      .rst_n(rst_n),
      .in_reset(in_reset),
      .armed(armed),
      .cycle(cycle),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pready(pready),
      .pslverr(pslverr),
      .prdata(prdata)
  );

  // APB ACCESS
  // Call just after a rising edge. A write that the block takes goes into the event log, so the
  // reference model sees the configuration change in order.
  task automatic apb_read(input int addr, output int data, output bit error);
    u_apb.transfer(1'b0, addr, 0, data, error);
  endtask

  task automatic apb_write(input int addr, input int data, output bit error);
    int unused;
    u_apb.transfer(1'b1, addr, data, unused, error);
    if (!error) scoreboard.log_register(EV_CONFIG, addr & 'hFFFC, data, cycle);
  endtask

  task automatic read_register(input int addr, output int data);
    bit error;
    apb_read(addr, data, error);
    if (error) fail($sformatf("APB read of %04h returned PSLVERR", addr));
  endtask

  task automatic write_register(input int addr, input int data);
    bit error;
    apb_write(addr, data, error);
    if (error) fail($sformatf("APB write of %04h returned PSLVERR", addr));
  endtask

  task automatic expect_read(input int addr, input int expected, input bit expect_error,
                             input string name);
    int data;
    bit error;
    apb_read(addr, data, error);
    if (error != expect_error) begin
      fail($sformatf(
           "APB read of %s (%04h): PSLVERR %0b, expected %0b", name, addr, error, expect_error));
    end
    if (data != expected) begin
      fail($sformatf("APB read of %s (%04h): %08h, expected %08h", name, addr, data, expected));
    end
  endtask

  task automatic expect_write(input int addr, input int data, input bit expect_error,
                              input string name);
    bit error;
    apb_write(addr, data, error);
    if (error != expect_error) begin
      fail($sformatf(
           "APB write of %s (%04h): PSLVERR %0b, expected %0b", name, addr, error, expect_error));
    end
  endtask

  // Read a status register for the model to check at this point of the event order
  task automatic sample_register(input int addr, output int data);
    read_register(addr, data);
    scoreboard.log_register(EV_CHECK, addr, data, cycle);
  endtask

endmodule
