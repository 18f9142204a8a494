// Handshake, selection, guard band and schedule checks of the scheduled-traffic egress.
module mlw_tas_checker
  import mlw_tas_pkg::*;
#(
  parameter int unsigned NUM_CLASSES = 8,
  localparam int unsigned CLASS_W = $clog2(NUM_CLASSES),
  localparam int unsigned NUM_MACS = 2,
  localparam int unsigned BUSY_W = TIME_W + 3,
  localparam int unsigned BUSY_NS_W = OPEN_W + 1
) (
  input logic clk,
  input logic rst_n,
  input logic [NUM_CLASSES-1:0] s_axis_tvalid,
  input logic [NUM_CLASSES-1:0] s_axis_tready,
  input logic [NUM_MACS-1:0] mac_tvalid,
  input logic [NUM_MACS-1:0] mac_tready,
  input logic [NUM_MACS-1:0][BEAT_W-1:0] mac_tdata,
  input logic [NUM_MACS-1:0][KEEP_W-1:0] mac_tkeep,
  input logic [NUM_MACS-1:0] mac_tlast,
  input logic [NUM_MACS-1:0] start,
  input logic [NUM_MACS-1:0][CLASS_W-1:0] winner,
  input logic [NUM_CLASSES-1:0] in_progress,
  input gates_t schedule_transmit_gates_s3,
  input logic schedule_transmit_blocked_s3,
  input gates_t csr_frame_preemption,
  input logic csr_preemption_enable,
  input logic preempt_hold,

  // GUARD BAND
  input logic [NUM_CLASSES-1:0][LENGTH_W-1:0] s_axis_tuser,
  input open_t [NUM_CLASSES-1:0] schedule_transmit_open_s3,
  input logic schedule_transmit_hold_close_s3,
  input logic [NUM_MACS-1:0][BUSY_W-1:0] link_busy,
  input logic [NUM_MACS-1:0][BUSY_NS_W-1:0] link_busy_ns,
  input logic [NUM_MACS-1:0] link_of_mac,

  // SCHEDULE
  input logic oper_valid,
  input logic realigning,
  input logic realign_running,
  input logic change_running,
  input logic change_pending,
  input logic change_ready,
  input logic grant_change,
  input logic grant_realign,
  input logic schedule_lists_switch,
  input logic table_filling
);

  typedef struct packed {
    logic busy;
    logic [CLASS_W-1:0] class_id;
  } mac_view_t;

  mac_view_t [NUM_MACS-1:0] mac_view;

  // Frame in progress per MAC, rebuilt from the ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_view <= '0;
    end else begin
      for (int mac_index = 0; mac_index < NUM_MACS; mac_index++) begin
        if (start[mac_index]) begin
          mac_view[mac_index] <= '{busy: 1'b1, class_id: winner[mac_index]};
        end else if (mac_tvalid[mac_index] && mac_tready[mac_index] && mac_tlast[mac_index]) begin
          mac_view[mac_index].busy <= 1'b0;
        end
      end
    end
  end

  for (genvar mac_index = 0; mac_index < NUM_MACS; mac_index++) begin : g_mac
    // HANDSHAKE
    assert property (@(posedge clk) disable iff (!rst_n)
        mac_tvalid[mac_index] && !mac_tready[mac_index] |=>
        mac_tvalid[mac_index] && $stable(mac_tdata[mac_index]) &&
        $stable(mac_tkeep[mac_index]) && $stable(mac_tlast[mac_index]))
    else $error("MAC %0d dropped or changed a beat on offer", mac_index);

    // ONE FRAME AT A TIME
    assert property (@(posedge clk) disable iff (!rst_n)
        start[mac_index] |-> !mac_view[mac_index].busy)
    else $error("MAC %0d started a frame inside another", mac_index);

    assert property (@(posedge clk) disable iff (!rst_n)
        mac_tvalid[mac_index] |-> mac_view[mac_index].busy)
    else $error("MAC %0d offers a beat outside a frame", mac_index);

    // GATES AND HOLD
    assert property (@(posedge clk) disable iff (!rst_n)
        start[mac_index] |-> schedule_transmit_gates_s3[winner[mac_index]] &&
        !schedule_transmit_blocked_s3 && !in_progress[winner[mac_index]])
    else $error("MAC %0d started class %0d on a closed gate", mac_index, winner[mac_index]);

    assert property (@(posedge clk) disable iff (!rst_n)
        start[mac_index] |-> csr_frame_preemption[winner[mac_index]] == (mac_index == 1))
    else $error("MAC %0d started a class of the other MAC", mac_index);
  end

  assert property (@(posedge clk) disable iff (!rst_n) start[1] |-> !preempt_hold)
  else $error("preemptable frame started under hold");

  assert property (@(posedge clk) disable iff (!rst_n)
      start[1] && !csr_preemption_enable |-> !start[0])
  else $error("two starts on one link");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(mac_view[0].busy && mac_view[1].busy && mac_view[0].class_id == mac_view[1].class_id))
  else $error("one class on both MACs");

  // GUARD BAND
  // A start that is not exempt fits its wire time and the link's busy time into the open time
  for (genvar mac_index = 0; mac_index < NUM_MACS; mac_index++) begin : g_guard
    assert property (@(posedge clk) disable iff (!rst_n)
        start[mac_index] && !(mac_index == 1 && csr_preemption_enable &&
        schedule_transmit_hold_close_s3) && schedule_transmit_open_s3[winner[mac_index]] != '1
        |-> 32'(wire_time(s_axis_tuser[winner[mac_index]])) +
        32'(link_busy_ns[link_of_mac[mac_index]]) <=
        32'(schedule_transmit_open_s3[winner[mac_index]]))
    else $error("MAC %0d started class %0d past its guard band", mac_index, winner[mac_index]);
  end

  // A lone start adds its whole wire time to the busy time after one cycle's fall, with nothing
  // lost however large the busy time grows below its top bit
  logic lone_mac;
  logic [BUSY_W-1:0] lone_wire;
  logic [NUM_MACS-1:0][BUSY_W-1:0] fallen;
  logic [NUM_MACS-1:0][BUSY_W-3:0] rounded_ns;

  assign lone_mac = start[1];
  assign lone_wire = BUSY_W'({wire_time(s_axis_tuser[winner[lone_mac]]), 3'b000});

  for (genvar link = 0; link < NUM_MACS; link++) begin : g_link
    assign fallen[link] = (link_busy[link] > BUSY_W'(125)) ? link_busy[link] - BUSY_W'(125) : '0;
    assign rounded_ns[link] = (BUSY_W - 2)'(link_busy[link] >> 3) +
        (BUSY_W - 2)'(link_busy[link][2:0] != '0);

    assert property (@(posedge clk) disable iff (!rst_n)
        !link_busy[link][BUSY_W-1] && $onehot(start) && link_of_mac[lone_mac] == link[0] |=>
        link_busy[link] == $past(fallen[link] + lone_wire))
    else $error("link %0d busy time did not take the start's whole wire time", link);

    // The compared busy time is the rounded-up nanoseconds, or all ones at and above its range
    assert property (@(posedge clk) disable iff (!rst_n)
        link_busy_ns[link] == ((rounded_ns[link] >= (BUSY_W - 2)'({BUSY_NS_W{1'b1}})) ?
        {BUSY_NS_W{1'b1}} : BUSY_NS_W'(rounded_ns[link])))
    else $error("link %0d compared busy time is not the busy time", link);

    assert property (@(posedge clk) disable iff (!rst_n)
        start == '0 |=> link_busy[link] <= $past(link_busy[link]))
    else $error("link %0d busy time rose without a start", link);
  end

  // SCHEDULE
  // One computation at a time on the shared engine, the change first, and no wait past one
  // computation
  int unsigned realign_wait;
  int unsigned change_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_wait <= 0;
      change_wait <= 0;
    end else begin
      realign_wait <= (realigning && !realign_running && !grant_realign) ? realign_wait + 1 : 0;
      change_wait <= (change_pending && !change_ready && !change_running && !grant_change) ?
          change_wait + 1 : 0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(realign_running && change_running))
  else $error("the remainder engine serves two computations");

  assert property (@(posedge clk) disable iff (!rst_n) !(grant_change && grant_realign))
  else $error("the remainder engine granted twice");

  assert property (@(posedge clk) disable iff (!rst_n)
      realign_wait <= REMAINDER_STEPS + 3 && change_wait <= REMAINDER_STEPS + 3)
  else $error("a request waited past one computation");

  // No gate opens while a realignment waits or computes
  assert property (@(posedge clk) disable iff (!rst_n)
      realigning && oper_valid |=> schedule_transmit_gates_s3 == '0)
  else $error("a gate opened during a realignment");

  // The open-time table of the new list is complete before it becomes oper
  assert property (@(posedge clk) disable iff (!rst_n) schedule_lists_switch |-> !table_filling)
  else $error("lists switched while the open-time table was filling");

  // CLASS SIDE
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axis_tready[class_index] |-> in_progress[class_index])
    else $error("class %0d ready without a frame in progress", class_index);

    assert property (@(posedge clk) disable iff (!rst_n)
        s_axis_tvalid[class_index] && !s_axis_tready[class_index] |=> s_axis_tvalid[class_index])
    else $error("class %0d source dropped a beat on offer", class_index);
  end

endmodule

bind mlw_tas mlw_tas_checker #(
  .NUM_CLASSES(NUM_CLASSES)
) u_tas_checker (
  .clk                            (clk),
  .rst_n                          (rst_sync_n),
  .s_axis_tvalid                  (s_axis_tvalid),
  .s_axis_tready                  (s_axis_tready),
  .mac_tvalid                     (u_transmit.mac_tvalid),
  .mac_tready                     (u_transmit.mac_tready),
  .mac_tdata                      (u_transmit.mac_tdata),
  .mac_tkeep                      (u_transmit.mac_tkeep),
  .mac_tlast                      (u_transmit.mac_tlast),
  .start                          (u_transmit.start),
  .winner                         (u_transmit.winner),
  .in_progress                    (u_transmit.in_progress),
  .schedule_transmit_gates_s3     (schedule_transmit_gates_s3),
  .schedule_transmit_blocked_s3   (schedule_transmit_blocked_s3),
  .csr_frame_preemption           (csr_frame_preemption),
  .csr_preemption_enable          (csr_preemption_enable),
  .preempt_hold                   (preempt_hold),
  .s_axis_tuser                   (s_axis_tuser),
  .schedule_transmit_open_s3      (schedule_transmit_open_s3),
  .schedule_transmit_hold_close_s3(schedule_transmit_hold_close_s3),
  .link_busy                      (u_transmit.link_busy),
  .link_busy_ns                   (u_transmit.link_busy_ns),
  .link_of_mac                    (u_transmit.link_of_mac),
  .oper_valid                     (u_schedule.oper_valid),
  .realigning                     (u_schedule.realigning),
  .realign_running                (u_schedule.realign_running),
  .change_running                 (u_schedule.change_running),
  .change_pending                 (u_schedule.change_pending),
  .change_ready                   (u_schedule.change_ready),
  .grant_change                   (u_schedule.grant_change),
  .grant_realign                  (u_schedule.grant_realign),
  .schedule_lists_switch          (schedule_lists_switch),
  .table_filling                  (u_open_table.fill_state != '0)
);
