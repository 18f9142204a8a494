// Ingress cell assembler: packs NUM_PORTS streams into cells and runs the write slot.
module mlw_ingress
  import mlw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned NUM_CLASSES = 8,
    // verilator lint_off UNUSEDPARAM
    // Cell ids come from the buffer at full width, so the assembler never needs the buffer size.
    parameter int unsigned NUM_CELLS = 4096,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned CLASS_BITS = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int unsigned TUSER_W = CLASS_BITS + NUM_PORTS
) (
    input logic clk,
    input logic rst_n,

    // INGRESS STREAMS
    input logic [NUM_PORTS-1:0] s_axis_tvalid,
    output logic [NUM_PORTS-1:0] s_axis_tready,
    input logic [NUM_PORTS-1:0][BEAT_BITS-1:0] s_axis_tdata,
    input logic [NUM_PORTS-1:0][BEAT_BYTES-1:0] s_axis_tkeep,
    input logic [NUM_PORTS-1:0] s_axis_tlast,
    input logic [NUM_PORTS-1:0][TUSER_W-1:0] s_axis_tuser,

    // WRITE SLOT
    output logic ingress_admission_valid_s0,
    output slot_cell_t ingress_admission_cell_s0,
    output logic ingress_admission_advance_s0,
    output logic ingress_admission_valid_s1,
    output slot_cell_t ingress_admission_cell_s1,
    output logic ingress_admission_fire_s1,
    input logic admission_ingress_write_s1,
    input logic admission_ingress_drop_s1,
    input port_map_t admission_ingress_copies_s1,
    input charge_t admission_ingress_charge_s1,

    // CELL WRITE
    input logic buffer_ingress_ready_s1,
    input cell_id_t buffer_ingress_cell_s1,
    output logic ingress_buffer_write_s1,
    output cell_data_t ingress_buffer_data_s1,
    output logic ingress_buffer_link_s1,
    output cell_id_t ingress_buffer_link_cell_s1,
    output logic ingress_buffer_chain_valid_s1,
    output chain_t ingress_buffer_chain_s1,

    // FRAME COMPLETION
    output logic ingress_queue_record_valid_s1,
    output cell_id_t ingress_queue_record_frame_s1,
    output frame_record_t ingress_queue_record_s1,
    output logic ingress_replicator_valid_s1,
    output replicate_t ingress_replicator_frame_s1,

    // STATISTICS
    output logic [NUM_PORTS-1:0] ingress_csr_frame,
    output logic [NUM_PORTS-1:0] ingress_csr_error_destination,
    output logic [NUM_PORTS-1:0] ingress_csr_error_length,
    output logic [NUM_PORTS-1:0] ingress_csr_error_keep
);

  localparam int unsigned PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  // PORTS
  logic [NUM_PORTS-1:0] port_slot_request;
  slot_cell_t [NUM_PORTS-1:0] port_slot_cell;
  cell_data_t [NUM_PORTS-1:0] port_slot_data;
  logic [NUM_PORTS-1:0] slot_port_grant;
  logic [NUM_PORTS-1:0] slot_port_fire;

  // ARBITRATION INTO S0
  logic grant_valid_s0;
  logic [NUM_PORTS-1:0] grant_s0;
  logic [PORT_INDEX_W-1:0] grant_index_s0;
  logic slot_load_s0;

  // LOOK-AHEAD, S0
  logic valid_s0;
  slot_cell_t cell_s0;
  logic [NUM_PORTS-1:0] select_s0;  // one-hot port of the look-ahead cell
  logic advance_s0;

  // SLOT, S1
  logic valid_s1;
  slot_cell_t cell_s1;
  logic [NUM_PORTS-1:0] select_s1;  // one-hot port of the slot cell
  logic fire_s1;
  logic written_s1;
  logic dropped_s1;
  logic [PORT_INDEX_W-1:0] port_s1;

  // FRAME STATE PER PORT
  cell_id_t [NUM_PORTS-1:0] frame_head;
  cell_id_t [NUM_PORTS-1:0] frame_tail;
  frame_cells_t [NUM_PORTS-1:0] frame_cells;
  frame_bytes_t [NUM_PORTS-1:0] frame_bytes;
  cell_id_t head_s1;
  cell_id_t tail_s1;
  frame_cells_t cells_s1;
  frame_bytes_t bytes_s1;
  cell_id_t next_head_s1;
  frame_cells_t next_cells_s1;
  frame_bytes_t next_bytes_s1;
  copies_t planned_s1;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    mlw_ingress_port #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_CLASSES(NUM_CLASSES),
        .PORT_INDEX (port)
    ) u_port (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .s_axis_tvalid             (s_axis_tvalid[port]),
        .s_axis_tready             (s_axis_tready[port]),
        .s_axis_tdata              (s_axis_tdata[port]),
        .s_axis_tkeep              (s_axis_tkeep[port]),
        .s_axis_tlast              (s_axis_tlast[port]),
        .s_axis_tuser              (s_axis_tuser[port]),
        .port_slot_request         (port_slot_request[port]),
        .port_slot_cell            (port_slot_cell[port]),
        .port_slot_data            (port_slot_data[port]),
        .slot_port_grant           (slot_port_grant[port]),
        .slot_port_fire            (slot_port_fire[port]),
        .slot_port_drop            (admission_ingress_drop_s1),
        .port_csr_frame            (ingress_csr_frame[port]),
        .port_csr_error_destination(ingress_csr_error_destination[port]),
        .port_csr_error_length     (ingress_csr_error_length[port]),
        .port_csr_error_keep       (ingress_csr_error_keep[port])
    );
  end

  // ROUND ROBIN OVER READY CELLS
  mlw_rr_arbiter #(
      .WIDTH(NUM_PORTS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (port_slot_request),
      .urgent     ('0),
      .advance    (slot_load_s0),
      .grant_valid(grant_valid_s0),
      .grant      (grant_s0),
      .grant_index(grant_index_s0)
  );

  // Each stage refills at the edge that empties it, so one cell can pass every cycle.
  assign advance_s0 = !valid_s1 || fire_s1;
  assign slot_load_s0 = !valid_s0 || advance_s0;
  assign slot_port_grant = slot_load_s0 ? grant_s0 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0  <= 1'b0;
      cell_s0   <= '0;
      select_s0 <= '0;
    end else if (slot_load_s0) begin
      valid_s0  <= grant_valid_s0;
      select_s0 <= grant_s0;
      if (grant_valid_s0) begin
        cell_s0 <= port_slot_cell[grant_index_s0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      cell_s1   <= '0;
      select_s1 <= '0;
    end else if (advance_s0) begin
      valid_s1  <= valid_s0;
      select_s1 <= select_s0;
      if (valid_s0) begin
        cell_s1 <= cell_s0;
      end
    end
  end

  assign ingress_admission_valid_s0 = valid_s0;
  assign ingress_admission_cell_s0 = cell_s0;
  assign ingress_admission_advance_s0 = advance_s0;

  // SLOT DECISION
  assign fire_s1 = valid_s1 &&
      (admission_ingress_drop_s1 || (admission_ingress_write_s1 && buffer_ingress_ready_s1));
  assign written_s1 = fire_s1 && admission_ingress_write_s1;
  assign dropped_s1 = fire_s1 && admission_ingress_drop_s1;
  assign slot_port_fire = fire_s1 ? select_s1 : '0;
  assign port_s1 = PORT_INDEX_W'(cell_s1.port);

  assign ingress_admission_valid_s1 = valid_s1;
  assign ingress_admission_cell_s1 = cell_s1;
  assign ingress_admission_fire_s1 = fire_s1;
  assign ingress_buffer_write_s1 = written_s1;

  // CELL DATA
  always_comb begin
    ingress_buffer_data_s1 = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      ingress_buffer_data_s1 = ingress_buffer_data_s1 |
          (port_slot_data[port] & {CELL_BITS{select_s1[port]}});
    end
  end

  // FRAME STATE OF THE SLOT PORT
  assign head_s1 = frame_head[port_s1];
  assign tail_s1 = frame_tail[port_s1];
  assign cells_s1 = frame_cells[port_s1];
  assign bytes_s1 = frame_bytes[port_s1];

  assign next_head_s1 = cell_s1.first ? buffer_ingress_cell_s1 : head_s1;
  assign next_cells_s1 = cell_s1.first ? frame_cells_t'(1) : cells_s1 + 1'b1;
  assign next_bytes_s1 = cell_s1.first ? frame_bytes_t'(cell_s1.fill) :
      bytes_s1 + frame_bytes_t'(cell_s1.fill);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_head  <= '0;
      frame_tail  <= '0;
      frame_cells <= '0;
      frame_bytes <= '0;
    end else if (fire_s1) begin
      if (written_s1) begin
        frame_head[port_s1]  <= next_head_s1;
        frame_tail[port_s1]  <= buffer_ingress_cell_s1;
        frame_cells[port_s1] <= cell_s1.last ? '0 : next_cells_s1;
        frame_bytes[port_s1] <= next_bytes_s1;
      end else begin
        frame_cells[port_s1] <= '0;
      end
    end
  end

  // LINK AND PARTIAL CHAIN
  assign ingress_buffer_link_s1 = written_s1 && !cell_s1.first;
  assign ingress_buffer_link_cell_s1 = tail_s1;

  assign ingress_buffer_chain_valid_s1 = dropped_s1 && (cells_s1 != '0);
  assign ingress_buffer_chain_s1 = '{head: head_s1, tail: tail_s1, cells: cells_s1};

  // FRAME COMPLETION
  assign planned_s1 = count_copies(admission_ingress_copies_s1);

  assign ingress_queue_record_valid_s1 = written_s1 && cell_s1.last;
  assign ingress_queue_record_frame_s1 = next_head_s1;
  assign ingress_queue_record_s1 = '{
          tail: buffer_ingress_cell_s1,
          cells: next_cells_s1,
          planned: planned_s1,
          charge: admission_ingress_charge_s1
      };

  assign ingress_replicator_valid_s1 = written_s1 && cell_s1.last;
  assign ingress_replicator_frame_s1 = '{
          frame: '{
              frame: next_head_s1,
              cells: next_cells_s1,
              bytes: next_bytes_s1,
              multicast: planned_s1 > copies_t'(1)
          },
          class_id: cell_s1.class_id,
          copies: admission_ingress_copies_s1
      };

endmodule
