// Scheduled-traffic egress with frame preemption, for one bridge port.
module mlw_tas
  import mlw_tas_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 8,
    parameter int unsigned LIST_DEPTH = 64,
    localparam int unsigned INDEX_W = $clog2(LIST_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input time_ns_t time_ns,

    // CLASS QUEUES
    input logic [NUM_CLASSES-1:0] s_axis_tvalid,
    output logic [NUM_CLASSES-1:0] s_axis_tready,
    input logic [NUM_CLASSES-1:0][BEAT_W-1:0] s_axis_tdata,
    input logic [NUM_CLASSES-1:0][KEEP_W-1:0] s_axis_tkeep,
    input logic [NUM_CLASSES-1:0] s_axis_tlast,
    input logic [NUM_CLASSES-1:0][LENGTH_W-1:0] s_axis_tuser,

    // EXPRESS MAC
    output logic m_axis_express_tvalid,
    input logic m_axis_express_tready,
    output logic [BEAT_W-1:0] m_axis_express_tdata,
    output logic [KEEP_W-1:0] m_axis_express_tkeep,
    output logic m_axis_express_tlast,

    // PREEMPTABLE MAC
    output logic m_axis_preemptable_tvalid,
    input logic m_axis_preemptable_tready,
    output logic [BEAT_W-1:0] m_axis_preemptable_tdata,
    output logic [KEEP_W-1:0] m_axis_preemptable_tkeep,
    output logic m_axis_preemptable_tlast,

    // MAC MERGE
    output logic preempt_hold,

    // APB
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr
);

  // RESET
  logic rst_sync_n;

  mlw_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // CONFIGURATION
  logic csr_gate_enable;
  logic csr_preemption_enable;
  gates_t csr_frame_preemption;
  interval_t csr_hold_advance;
  interval_t csr_release_advance;
  time_ns_t admin_base_time;
  interval_t admin_cycle_time;
  logic [LIST_LENGTH_W-1:0] admin_length;
  time_ns_t oper_base_time;
  interval_t oper_cycle_time;
  logic [LIST_LENGTH_W-1:0] oper_length;
  logic csr_schedule_change_start;
  logic csr_lists_gates_write;
  logic csr_lists_interval_write;
  logic [INDEX_W-1:0] csr_lists_index;
  logic [APB_DATA_W-1:0] csr_lists_data;

  // LISTS
  list_entry_t [LIST_DEPTH-1:0] admin_list;
  list_entry_t [LIST_DEPTH-1:0] oper_list;

  // OPEN-TIME TABLE
  logic schedule_table_read;
  logic [INDEX_W-1:0] schedule_table_index;
  open_t [NUM_CLASSES-1:0] table_schedule_run;
  open_t [NUM_CLASSES-1:0] table_schedule_admin_first_open;
  open_t [NUM_CLASSES-1:0] table_schedule_admin_first_after;
  interval_t table_schedule_admin_first_room;
  open_t [NUM_CLASSES-1:0] table_schedule_oper_first_open;
  open_t [NUM_CLASSES-1:0] table_schedule_oper_first_after;
  interval_t table_schedule_oper_first_room;

  // SCHEDULE
  logic schedule_lists_switch;
  logic schedule_csr_change_pending;
  logic schedule_csr_change_known;
  time_ns_t schedule_csr_change_time;
  logic schedule_csr_oper_valid;
  logic [INDEX_W-1:0] schedule_csr_entry;
  gates_t schedule_transmit_gates_s3;
  open_t [NUM_CLASSES-1:0] schedule_transmit_open_s3;
  logic schedule_transmit_blocked_s3;
  logic schedule_transmit_hold_close_s3;
  logic schedule_transmit_hold_s3;

  // STATISTICS EVENTS
  logic [NUM_CLASSES-1:0] transmit_csr_frame;
  logic [NUM_CLASSES-1:0] transmit_csr_guard_wait;
  logic [NUM_CLASSES-1:0] transmit_csr_length_mismatch;

  assign preempt_hold = schedule_transmit_hold_s3 && csr_preemption_enable;

  mlw_tas_csr #(
      .NUM_CLASSES(NUM_CLASSES),
      .LIST_DEPTH (LIST_DEPTH)
  ) u_csr (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .psel                        (psel),
      .penable                     (penable),
      .pwrite                      (pwrite),
      .paddr                       (paddr),
      .pwdata                      (pwdata),
      .prdata                      (prdata),
      .pready                      (pready),
      .pslverr                     (pslverr),
      .csr_gate_enable             (csr_gate_enable),
      .csr_preemption_enable       (csr_preemption_enable),
      .csr_frame_preemption        (csr_frame_preemption),
      .csr_hold_advance            (csr_hold_advance),
      .csr_release_advance         (csr_release_advance),
      .admin_base_time             (admin_base_time),
      .admin_cycle_time            (admin_cycle_time),
      .admin_length                (admin_length),
      .oper_base_time              (oper_base_time),
      .oper_cycle_time             (oper_cycle_time),
      .oper_length                 (oper_length),
      .csr_schedule_change_start   (csr_schedule_change_start),
      .csr_lists_gates_write       (csr_lists_gates_write),
      .csr_lists_interval_write    (csr_lists_interval_write),
      .csr_lists_index             (csr_lists_index),
      .csr_lists_data              (csr_lists_data),
      .admin_list                  (admin_list),
      .oper_list                   (oper_list),
      .schedule_lists_switch       (schedule_lists_switch),
      .schedule_csr_change_pending (schedule_csr_change_pending),
      .schedule_csr_change_known   (schedule_csr_change_known),
      .schedule_csr_change_time    (schedule_csr_change_time),
      .schedule_csr_oper_valid     (schedule_csr_oper_valid),
      .schedule_csr_entry          (schedule_csr_entry),
      .preempt_hold                (preempt_hold),
      .transmit_csr_frame          (transmit_csr_frame),
      .transmit_csr_guard_wait     (transmit_csr_guard_wait),
      .transmit_csr_length_mismatch(transmit_csr_length_mismatch)
  );

  mlw_tas_lists #(
      .NUM_CLASSES(NUM_CLASSES),
      .LIST_DEPTH (LIST_DEPTH)
  ) u_lists (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .csr_lists_gates_write   (csr_lists_gates_write),
      .csr_lists_interval_write(csr_lists_interval_write),
      .csr_lists_index         (csr_lists_index),
      .csr_lists_data          (csr_lists_data),
      .schedule_lists_switch   (schedule_lists_switch),
      .admin_list              (admin_list),
      .oper_list               (oper_list)
  );

  mlw_tas_open_table #(
      .NUM_CLASSES(NUM_CLASSES),
      .LIST_DEPTH (LIST_DEPTH)
  ) u_open_table (
      .clk                             (clk),
      .rst_n                           (rst_sync_n),
      .csr_schedule_change_start       (csr_schedule_change_start),
      .admin_list                      (admin_list),
      .admin_length                    (admin_length),
      .admin_cycle_time                (admin_cycle_time),
      .schedule_lists_switch           (schedule_lists_switch),
      .schedule_table_read             (schedule_table_read),
      .schedule_table_index            (schedule_table_index),
      .table_schedule_run              (table_schedule_run),
      .table_schedule_admin_first_open (table_schedule_admin_first_open),
      .table_schedule_admin_first_after(table_schedule_admin_first_after),
      .table_schedule_admin_first_room (table_schedule_admin_first_room),
      .table_schedule_oper_first_open  (table_schedule_oper_first_open),
      .table_schedule_oper_first_after (table_schedule_oper_first_after),
      .table_schedule_oper_first_room  (table_schedule_oper_first_room)
  );

  mlw_tas_schedule #(
      .NUM_CLASSES(NUM_CLASSES),
      .LIST_DEPTH (LIST_DEPTH)
  ) u_schedule (
      .clk                             (clk),
      .rst_n                           (rst_sync_n),
      .time_ns                         (time_ns),
      .csr_gate_enable                 (csr_gate_enable),
      .csr_hold_advance                (csr_hold_advance),
      .csr_release_advance             (csr_release_advance),
      .csr_schedule_change_start       (csr_schedule_change_start),
      .admin_base_time                 (admin_base_time),
      .admin_cycle_time                (admin_cycle_time),
      .admin_length                    (admin_length),
      .admin_first_entry               (admin_list[0]),
      .oper_base_time                  (oper_base_time),
      .oper_cycle_time                 (oper_cycle_time),
      .oper_length                     (oper_length),
      .oper_list                       (oper_list),
      .schedule_table_read             (schedule_table_read),
      .schedule_table_index            (schedule_table_index),
      .table_schedule_run              (table_schedule_run),
      .table_schedule_admin_first_open (table_schedule_admin_first_open),
      .table_schedule_admin_first_after(table_schedule_admin_first_after),
      .table_schedule_admin_first_room (table_schedule_admin_first_room),
      .table_schedule_oper_first_open  (table_schedule_oper_first_open),
      .table_schedule_oper_first_after (table_schedule_oper_first_after),
      .table_schedule_oper_first_room  (table_schedule_oper_first_room),
      .schedule_lists_switch           (schedule_lists_switch),
      .schedule_csr_change_pending     (schedule_csr_change_pending),
      .schedule_csr_change_known       (schedule_csr_change_known),
      .schedule_csr_change_time        (schedule_csr_change_time),
      .schedule_csr_oper_valid         (schedule_csr_oper_valid),
      .schedule_csr_entry              (schedule_csr_entry),
      .schedule_transmit_gates_s3      (schedule_transmit_gates_s3),
      .schedule_transmit_open_s3       (schedule_transmit_open_s3),
      .schedule_transmit_blocked_s3    (schedule_transmit_blocked_s3),
      .schedule_transmit_hold_close_s3 (schedule_transmit_hold_close_s3),
      .schedule_transmit_hold_s3       (schedule_transmit_hold_s3)
  );

  mlw_tas_transmit #(
      .NUM_CLASSES(NUM_CLASSES)
  ) u_transmit (
      .clk                            (clk),
      .rst_n                          (rst_sync_n),
      .s_axis_tvalid                  (s_axis_tvalid),
      .s_axis_tready                  (s_axis_tready),
      .s_axis_tdata                   (s_axis_tdata),
      .s_axis_tkeep                   (s_axis_tkeep),
      .s_axis_tlast                   (s_axis_tlast),
      .s_axis_tuser                   (s_axis_tuser),
      .mac_tvalid                     ({m_axis_preemptable_tvalid, m_axis_express_tvalid}),
      .mac_tready                     ({m_axis_preemptable_tready, m_axis_express_tready}),
      .mac_tdata                      ({m_axis_preemptable_tdata, m_axis_express_tdata}),
      .mac_tkeep                      ({m_axis_preemptable_tkeep, m_axis_express_tkeep}),
      .mac_tlast                      ({m_axis_preemptable_tlast, m_axis_express_tlast}),
      .schedule_transmit_gates_s3     (schedule_transmit_gates_s3),
      .schedule_transmit_open_s3      (schedule_transmit_open_s3),
      .schedule_transmit_blocked_s3   (schedule_transmit_blocked_s3),
      .schedule_transmit_hold_close_s3(schedule_transmit_hold_close_s3),
      .preempt_hold                   (preempt_hold),
      .csr_frame_preemption           (csr_frame_preemption),
      .csr_preemption_enable          (csr_preemption_enable),
      .transmit_csr_frame             (transmit_csr_frame),
      .transmit_csr_guard_wait        (transmit_csr_guard_wait),
      .transmit_csr_length_mismatch   (transmit_csr_length_mismatch)
  );

endmodule
