// Protocol and counter checks for the APB register block.
module mlw_csr_checker
  import mlw_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 16,
  parameter int unsigned NUM_CLASSES = 8,
  localparam int unsigned CLASS_BITS = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
  localparam int unsigned PORT_BITS = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
  localparam int unsigned QUEUE_BITS = PORT_BITS + CLASS_BITS,
  localparam int unsigned PORT_STATISTICS = 5,
  localparam int unsigned KIND_W = 3
) (
  input logic clk,
  input logic rst_n,

  // APB
  input logic psel,
  input logic penable,
  input logic pwrite,
  input logic [APB_ADDR_W-1:0] paddr,
  input logic [APB_DATA_W-1:0] pwdata,
  input logic [APB_DATA_W-1:0] prdata,
  input logic pready,
  input logic pslverr,

  // STATISTICS STATE
  input logic [APB_DATA_W-1:0] drop_count[NUM_PORTS][NUM_CLASSES],
  input logic [APB_DATA_W-1:0] pushout_count[NUM_PORTS][NUM_CLASSES],
  input count_t watermark[NUM_PORTS][NUM_CLASSES],
  input logic [APB_DATA_W-1:0] port_count[NUM_PORTS][PORT_STATISTICS],
  input logic clear_drop,
  input logic clear_pushout,
  input logic clear_watermark,
  input logic clear_port,
  input logic [QUEUE_BITS-1:0] clear_queue,
  input logic [PORT_BITS-1:0] clear_port_index,
  input logic [KIND_W-1:0] clear_kind
);

  // CHECK ENABLE
  // The checks run from the first edge after reset. rst_n only resets this flop, so it is not also
  // sampled as data, and the checks of the first cycle after reset are left to the testbench.
  logic checking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking <= 1'b0;
    end else begin
      checking <= 1'b1;
    end
  end

  // RESET
  // Random initial state makes PREADY meaningless before the first reset, so this check waits for
  // one reset to be seen.
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  a_pready_low_in_reset :
  assert property (@(posedge clk) reset_seen && !checking |-> !pready)
  else $error("PREADY high in reset");

  // SLAVE RESPONSE
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!checking || !reset_seen) pready |-> psel && penable)
  else $error("PREADY outside the access phase");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!checking || !reset_seen) pslverr |-> pready)
  else $error("PSLVERR without PREADY");

  a_setup_not_ready :
  assert property (@(posedge clk) disable iff (!checking || !reset_seen) psel && !penable |=> !pready)
  else $error("PREADY in the cycle after the setup phase");

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!checking || !reset_seen) psel && penable && !pready |=> pready)
  else $error("PREADY not in the second access cycle");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!checking || !reset_seen) pready && pslverr |-> prdata == '0)
  else $error("erroring transfer returned data");

  // MASTER STABILITY
  a_access_follows_setup :
  assert property (@(posedge clk) disable iff (!checking || !reset_seen) psel && !penable |=> psel && penable)
  else $error("setup phase not followed by the access phase");

  a_transfer_stable :
  assert property (@(posedge clk) disable iff (!checking || !reset_seen) psel && !pready |=> psel && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )))
  else $error("APB request changed inside a transfer");

  a_enable_held :
  assert property (@(posedge clk) disable iff (!checking || !reset_seen) psel && penable && !pready |=> penable)
  else $error("PENABLE dropped before PREADY");

  // COUNTERS NEVER WRAP
  // A counter falls only when it is cleared, and the clear is seen in the cycle before the edge.
  // The previous values are kept in local flops because $past inside a generate loop returns one
  // shared history in Verilator 5.052.
  logic [CLASS_BITS-1:0] clear_class;
  logic [ PORT_BITS-1:0] clear_queue_port;

  assign {clear_queue_port, clear_class} = clear_queue;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
      logic queue_selected;
      logic [APB_DATA_W-1:0] drop_value;
      logic [APB_DATA_W-1:0] pushout_value;
      count_t watermark_value;
      logic [APB_DATA_W-1:0] drop_previous;
      logic [APB_DATA_W-1:0] pushout_previous;
      count_t watermark_previous;
      logic drop_cleared;
      logic pushout_cleared;
      logic watermark_cleared;

      assign queue_selected = clear_queue_port == PORT_BITS'(port) &&
          clear_class == CLASS_BITS'(class_index);
      assign drop_value = drop_count[port][class_index];
      assign pushout_value = pushout_count[port][class_index];
      assign watermark_value = watermark[port][class_index];

      always_ff @(posedge clk) begin
        drop_previous <= drop_value;
        pushout_previous <= pushout_value;
        watermark_previous <= watermark_value;
        drop_cleared <= clear_drop && queue_selected;
        pushout_cleared <= clear_pushout && queue_selected;
        watermark_cleared <= clear_watermark && queue_selected;
      end

      a_drop_no_wrap :
      assert property (@(posedge clk) disable iff (!checking || !reset_seen)
                       drop_cleared || drop_value >= drop_previous)
      else $error("DROP_COUNT of port %0d class %0d fell without a clear", port, class_index);

      a_pushout_no_wrap :
      assert property (@(posedge clk) disable iff (!checking || !reset_seen)
                       pushout_cleared || pushout_value >= pushout_previous)
      else $error("PUSHOUT_COUNT of port %0d class %0d fell without a clear", port, class_index);

      a_watermark_no_fall :
      assert property (@(posedge clk) disable iff (!checking || !reset_seen)
                       watermark_cleared || watermark_value >= watermark_previous)
      else $error("WATERMARK of port %0d class %0d fell without a write", port, class_index);
    end

    for (genvar kind = 0; kind < PORT_STATISTICS; kind++) begin : g_kind
      logic [APB_DATA_W-1:0] count_value;
      logic [APB_DATA_W-1:0] count_previous;
      logic count_cleared;

      assign count_value = port_count[port][kind];

      always_ff @(posedge clk) begin
        count_previous <= count_value;
        count_cleared <= clear_port && clear_port_index == PORT_BITS'(port) &&
            clear_kind == KIND_W'(kind);
      end

      a_port_no_wrap :
      assert property (@(posedge clk) disable iff (!checking || !reset_seen)
                       count_cleared || count_value >= count_previous)
      else $error("port %0d counter %0d fell without a clear", port, kind);
    end
  end

endmodule

bind mlw_csr mlw_csr_checker #(
  .NUM_PORTS  (NUM_PORTS),
  .NUM_CLASSES(NUM_CLASSES)
) u_csr_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .psel            (psel),
  .penable         (penable),
  .pwrite          (pwrite),
  .paddr           (paddr),
  .pwdata          (pwdata),
  .prdata          (prdata),
  .pready          (pready),
  .pslverr         (pslverr),
  .drop_count      (u_statistics.drop_count),
  .pushout_count   (u_statistics.pushout_count),
  .watermark       (u_statistics.watermark),
  .port_count      (u_statistics.port_count),
  .clear_drop      (u_statistics.clear_drop),
  .clear_pushout   (u_statistics.clear_pushout),
  .clear_watermark (u_statistics.clear_watermark),
  .clear_port      (u_statistics.clear_port),
  .clear_queue     (u_statistics.clear_queue),
  .clear_port_index(u_statistics.clear_port_index),
  .clear_kind      (u_statistics.clear_kind)
);
