module mlw_units_harness
  import mlw_tb_pkg::*;
  import mlw_ref_model_pkg::*;
  import mlw_register_model_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned NUM_CLASSES = 2,
    parameter int unsigned NUM_CELLS = 32,
    parameter bit EXACT_VICTIM = 1'b0,
    parameter string BUILD_NAME = "small",
    localparam int unsigned CLASS_BITS = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int unsigned TUSER_W = CLASS_BITS + NUM_PORTS,
    localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES
) (
    output logic   clk,
    output logic   rst_n,
    output logic   in_reset,
    output longint cycle,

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
    output logic [NUM_PORTS-1:0] egress_pause,

    // APB
    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,

    // REGISTER BLOCK NETS, READ ONLY
    input logic [NUM_PORTS-1:0] rx_event,  // ingress_csr_frame
    input logic [NUM_PORTS-1:0] tx_event,  // egress_csr_frame
    input logic [NUM_PORTS-1:0] destination_event,
    input logic [NUM_PORTS-1:0] length_event,
    input logic [NUM_PORTS-1:0] keep_event,
    input logic drop_valid,
    input int drop_class,
    input logic [NUM_PORTS-1:0] drop_copies,
    input logic pushout_valid,  // queue_admission_response_valid
    input logic pushout_done,
    input int pushout_queue,
    input int queue_length[NUM_QUEUES],
    input int status_inputs[6],  // free cells, free entries, held cells, held entries, Max, key
    input logic pushout_enable,  // csr_pushout_enable
    input int class_limit[NUM_CLASSES],
    input int quantum[NUM_CLASSES],
    input int reserve[NUM_QUEUES],

    // COUNTER LOAD
    output logic deposit_request,  // toggles once per load
    output int   deposit_address,
    output int   deposit_value,

    // REPLICATOR MONITOR
    input logic   replicator_drained,
    input longint replicator_appends,
    input longint replicator_frames,
    input longint replicator_waiting_cycles,
    input longint replicator_waiting_appends,
    input longint replicator_protected_frames,
    input longint replicator_overtakes
);

  localparam realtime CLOCK_PERIOD = 15.625ns;  // 64 MHz
  localparam longint unsigned COUNT_TOP = 64'hFFFF_FFFF;
  localparam int EVENT_KINDS = 5;  // RX, TX and the three errors, in register order

  import "DPI-C" function int mlw_csr_header_register(
    input  int index,
    input  int ports,
    input  int classes,
    input  int cells,
    input  int exact_victim,
    output int offset,
    output int reset_value,
    output int field_mask,
    output int access
  );
  import "DPI-C" function string mlw_csr_header_name(
    input int index,
    input int ports,
    input int classes,
    input int cells
  );

  typedef struct {
    bit pushout_enable;
    int class_limit[NUM_CLASSES];
    int quantum[NUM_CLASSES];
    int reserve[NUM_QUEUES];
  } configuration_t;

  typedef struct {
    int data;
    bit error;
    longint setup_cycle;
    longint complete_cycle;
    configuration_t outputs;  // in the cycle that completes the transfer
  } apb_result_t;

  // Frame mix of the busy sources
  typedef struct {
    int load_percent;  // of line rate, or unpaced at 100
    bit unpaced;
    int min_length;
    int max_length;
    int protected_percent;
    int unicast_percent;
    int broadcast_percent;  // the rest are random bitmaps of two or more ports
    int error_percent;
    int frames;  // per port, or -1 for no limit
  } profile_t;

  int reset_edges;
  logic traffic_enable;
  logic armed;
  logic [NUM_PORTS-1:0] ingress_idle;
  logic [NUM_PORTS-1:0] pause_directed;
  logic [NUM_PORTS-1:0] pause_random;
  int ingress_peak[NUM_PORTS];
  int egress_peak[NUM_PORTS];
  int stall_peak[NUM_PORTS];
  longint watchdog_limit;
  mlw_random rng;
  int seed;
  string test;

  // CLOCK, PORTS AND APB
  mlw_tb_ports #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CLASSES (NUM_CLASSES),
      .CLOCK_PERIOD(CLOCK_PERIOD)
  ) u_ports (
      .clk(clk),
      .rst_n(rst_n),
      .in_reset(in_reset),
      .reset_edges(reset_edges),
      .armed(armed),
      .cycle(cycle),
      .traffic_enable(traffic_enable),
      .ingress_idle(ingress_idle),
      .ingress_peak(ingress_peak),
      .egress_peak(egress_peak),
      .stall_peak(stall_peak),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  // PAUSE
  initial pause_random = '0;

  always @(posedge clk) begin
    if (setup != null && setup.pause_random) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pause_random[p] && rng.next32() % setup.pause_on_mean == 0) pause_random[p] <= 1'b0;
        if (!pause_random[p] && rng.next32() % setup.pause_off_mean == 0) pause_random[p] <= 1'b1;
      end
    end else begin
      pause_random <= '0;
    end
  end

  assign egress_pause = pause_directed | pause_random;

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > watchdog_limit) fail($sformatf("watchdog expired at cycle %0d", cycle));
  end

  // REGISTER MODEL
  // The model sees the register block's inputs cycle by cycle, as the unit sees them, so every
  // read is checked exactly. A cycle is numbered by the value of cycle while it runs.
  mlw_csr_model registers;
  bit reset_pending;
  longint first_cycle;  // first cycle after the last reset
  int status_last[6];
  int length_last[NUM_QUEUES];
  longint setup_seen;
  longint complete_seen;
  configuration_t outputs_seen;
  longint port_events[NUM_PORTS][EVENT_KINDS];  // since the last reset
  longint drop_events[NUM_QUEUES];
  longint pushout_events[NUM_QUEUES];
  int busiest_cycle;  // most counter events in one cycle

  initial begin
    reset_pending = 1'b1;
    first_cycle   = -1;
    busiest_cycle = 0;
  end

  function automatic configuration_t configuration();
    configuration_t value;
    value.pushout_enable = pushout_enable;
    value.class_limit = class_limit;
    value.quantum = quantum;
    value.reserve = reserve;
    return value;
  endfunction

  function automatic void clear_event_totals();
    foreach (port_events[p, k]) port_events[p][k] = 0;
    foreach (drop_events[q]) drop_events[q] = 0;
    foreach (pushout_events[q]) pushout_events[q] = 0;
  endfunction

  function automatic void feed_model();
    logic [NUM_PORTS-1:0] kinds[EVENT_KINDS];
    int in_cycle = 0;
    bit fresh = reset_pending;
    if (fresh) begin
      registers.reset(cycle);
      first_cycle = cycle;
      clear_event_totals();
      reset_pending = 1'b0;
    end

    if (fresh || status_inputs != status_last) begin
      registers.status_change(
          '{
              free_cells: status_inputs[0],
              free_entries: status_inputs[1],
              held_cells: status_inputs[2],
              held_entries: status_inputs[3],
              max_queue: status_inputs[4],
              max_key: status_inputs[5]
          },
          cycle);
      status_last = status_inputs;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (fresh || queue_length[q] != length_last[q])
        registers.length_change(q, queue_length[q], cycle);
      length_last[q] = queue_length[q];
    end

    kinds = '{rx_event, tx_event, destination_event, length_event, keep_event};
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < EVENT_KINDS; k++) begin
        if (kinds[k][p]) begin
          registers.port_event(p, k, cycle);
          port_events[p][k]++;
          in_cycle++;
        end
      end
      if (drop_valid && drop_copies[p]) begin
        registers.drop_event(p * NUM_CLASSES + drop_class, cycle);
        drop_events[p*NUM_CLASSES+drop_class]++;
        in_cycle++;
      end
    end
    if (pushout_valid && pushout_done) begin
      registers.pushout_event(pushout_queue, cycle);
      pushout_events[pushout_queue]++;
      in_cycle++;
    end
    if (in_cycle > busiest_cycle) busiest_cycle = in_cycle;
  endfunction

  always @(posedge clk) begin
    if (registers != null) begin
      if (in_reset) reset_pending = 1'b1;
      else feed_model();
      if (psel && !penable) setup_seen = cycle;
      if (psel && penable && pready) begin
        complete_seen = cycle;
        outputs_seen  = configuration();
      end
    end
  end

  // REGISTER CHECKS
  function automatic void check_configuration(configuration_t value, string where);
    if (value.pushout_enable !== registers.pushout_enable) begin
      fail($sformatf(
           "csr_pushout_enable %0d, expected %0d %s",
           value.pushout_enable,
           registers.pushout_enable,
           where
           ));
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (value.class_limit[c] != registers.class_limit[c]) begin
        fail($sformatf(
             "csr_class_limit[%0d] %0d, expected %0d %s",
             c,
             value.class_limit[c],
             registers.class_limit[c],
             where
             ));
      end
      if (value.quantum[c] != registers.quantum[c]) begin
        fail($sformatf(
             "csr_quantum[%0d] %0d, expected %0d %s",
             c,
             value.quantum[c],
             registers.quantum[c],
             where
             ));
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (value.reserve[q] != registers.reserve[q]) begin
        fail($sformatf(
             "csr_reserve[%0d] %0d, expected %0d %s",
             q,
             value.reserve[q],
             registers.reserve[q],
             where
             ));
      end
    end
  endfunction

  // BUS PROCESS
  // Every transfer and its check run in this one process, so the access and check code is built
  // once rather than at every call. A request made just after a rising edge starts its setup phase
  // in that cycle.
  typedef enum int {
    BUS_READ,
    BUS_WRITE,
    BUS_CHECK_READ,
    BUS_CHECK_WRITE
  } bus_kind_e;

  bit bus_request;
  bus_kind_e bus_kind;
  int bus_address;
  int bus_data;
  apb_result_t bus_result;

  initial begin
    bus_request = 1'b0;
    forever begin
      int read_data;
      bit error;
      wait (bus_request);
      read_data = 0;
      if (bus_kind inside {BUS_WRITE, BUS_CHECK_WRITE}) begin
        u_ports.apb_write(bus_address, bus_data, error);
      end else begin
        u_ports.apb_read(bus_address, read_data, error);
      end
      bus_result.data = read_data;
      bus_result.error = error;
      bus_result.setup_cycle = setup_seen;
      bus_result.complete_cycle = complete_seen;
      bus_result.outputs = outputs_seen;
      if (bus_kind == BUS_CHECK_READ) check_read_result(bus_address, bus_result);
      if (bus_kind == BUS_CHECK_WRITE) check_write_result(bus_address, bus_data, bus_result);
      bus_request = 1'b0;
    end
  end

  task automatic bus_call(input bus_kind_e kind, input int address, input int data,
                          output apb_result_t result);
    bus_kind = kind;
    bus_address = address;
    bus_data = data;
    bus_request = 1'b1;
    wait (!bus_request);
    result = bus_result;
  endtask

  task automatic transfer(input bit write, input int address, input int data,
                          output apb_result_t result);
    bus_call(write ? BUS_WRITE : BUS_READ, address, data, result);
  endtask

  task automatic check_read(input int address);
    apb_result_t result;
    bus_call(BUS_CHECK_READ, address, 0, result);
  endtask

  task automatic check_write(input int address, input int unsigned data);
    apb_result_t result;
    bus_call(BUS_CHECK_WRITE, address, data, result);
  endtask

  function automatic void check_read_result(int address, apb_result_t result);
    int unsigned expected;
    bit expected_error;
    registers.read(address, result.setup_cycle, expected, expected_error);
    if (result.error !== expected_error || result.data !== expected) begin
      fail($sformatf(
           "read 0x%04x set up in cycle %0d returned 0x%08x error %b, expected 0x%08x error %0d",
           address,
           result.setup_cycle,
           result.data,
           result.error,
           expected,
           expected_error
           ));
    end
  endfunction

  // The outputs must hold their old value up to the completing edge and change at it.
  function automatic void check_write_result(int address, int unsigned data, apb_result_t result);
    bit expected_error;
    check_configuration(result.outputs, "in the cycle that completes a write");
    registers.write(address, data, result.complete_cycle, expected_error);
    if (result.error !== expected_error) begin
      fail($sformatf(
           "write 0x%04x answered error %b, expected %0d", address, result.error, expected_error));
    end
    check_configuration(configuration(), $sformatf("after the write of 0x%04x", address));
  endfunction

  task automatic read_all();
    foreach (registers.locations[i]) check_read(registers.locations[i].offset);
  endtask

  function automatic location_t find(register_e name, int index);
    foreach (registers.locations[i]) begin
      if (registers.locations[i].name == name && registers.locations[i].index == index) begin
        return registers.locations[i];
      end
    end
    fail($sformatf("no register %s[%0d]", name.name(), index));
    return registers.locations[0];
  endfunction

  function automatic int offset_of(register_e name, int index);
    location_t location = find(name, index);
    return location.offset;
  endfunction

  // In the bounded tests the reserves add up to at most NUM_CELLS. The bits above the field stay
  // random.
  bit bounded_reserves;

  function automatic int unsigned random_data(location_t location);
    if (location.name == MAP_QUANTUM && rng.chance(40)) return rng.range(0, QUANTUM_MIN);
    if (location.name == MAP_RESERVE && bounded_reserves) begin
      return (rng.next32() & ~32'h1FFF) | rng.range(0, NUM_CELLS / NUM_QUEUES);
    end
    return rng.next32();
  endfunction

  task automatic write_random_configuration();
    foreach (registers.locations[i]) begin
      if (registers.access(registers.locations[i].name) == ACCESS_RW) begin
        check_write(registers.locations[i].offset, random_data(registers.locations[i]));
      end
    end
  endtask

  // Back to the reset configuration, so traffic can drain
  task automatic restore_configuration();
    foreach (registers.locations[i]) begin
      location_t location = registers.locations[i];
      if (registers.access(location.name) == ACCESS_RW) begin
        check_write(location.offset, registers.reset_value(location));
      end
    end
  endtask

  // BUSY SOURCES
  // Each port's directed queue is kept topped up with frames of the profile.
  bit busy;
  profile_t profile;
  int frames_made[NUM_PORTS];

  function automatic int pick_destinations(int port);
    int choice = rng.range(0, 99);
    if (choice < profile.unicast_percent) return 1 << rng.range(0, NUM_PORTS - 1);
    if (choice < profile.unicast_percent + profile.broadcast_percent) return (1 << NUM_PORTS) - 1;
    forever begin
      int bitmap = rng.range(1, (1 << NUM_PORTS) - 1);
      if ($countones(bitmap) > 1) return bitmap;
    end
  endfunction

  function automatic mlw_frame busy_frame(int port);
    int class_id = rng.chance(
        profile.protected_percent
    ) ? NUM_CLASSES - 1 : rng.range(
        0, NUM_CLASSES - 2
    );
    int length = rng.range(profile.min_length, profile.max_length);
    mlw_frame frame;
    if (rng.chance(profile.error_percent)) begin
      case (rng.range(
          0, 2
      ))
        0: begin
          frame = traffic.make_frame(port, length, class_id, 0);
          frame.intended_error = ERR_DEST;
        end
        1: begin
          frame = traffic.make_frame(
              port,
              rng.range(
                  FRAME_MAX_BYTES + 1, FRAME_MAX_BYTES + 64
              ),
              class_id,
              pick_destinations(
                  port)
          );
          frame.intended_error = ERR_LENGTH;
        end
        default: begin
          frame = traffic.make_frame(port, (length < 16) ? 16 : length, class_id,
                                     pick_destinations(port));
          frame.intended_error = ERR_KEEP;
          frame.keep_fault_beat = 0;
          frame.keep_fault_value = 8'h0F;
        end
      endcase
      return frame;
    end
    return traffic.make_frame(port, length, class_id, pick_destinations(port));
  endfunction

  always @(posedge clk) begin
    if (busy) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (traffic.directed[p].items.size() < 2
            && (profile.frames < 0 || frames_made[p] < profile.frames)) begin
          traffic.add_directed(busy_frame(p));
          frames_made[p]++;
        end
      end
    end
  end

  task automatic start_busy(profile_t mix);
    profile = mix;
    foreach (frames_made[p]) frames_made[p] = 0;
    traffic.paced = !mix.unpaced;
    traffic.load_percent = mix.unpaced ? 100 : mix.load_percent;
    busy = 1'b1;
    traffic_enable <= 1'b1;
  endtask

  function automatic bit busy_done();
    foreach (frames_made[p]) if (frames_made[p] < profile.frames) return 1'b0;
    return 1'b1;
  endfunction

  task automatic stop_busy();
    busy = 1'b0;
    repeat (4) @(posedge clk);
    while (ingress_idle != '1) @(posedge clk);
    foreach (traffic.directed[p]) while (traffic.directed[p].items.size() != 0) @(posedge clk);
    while (ingress_idle != '1) @(posedge clk);
  endtask

  localparam profile_t PROFILE_BUSY = '{
      load_percent: 100,
      unpaced: 1'b0,
      min_length: 16,
      max_length: 300,
      protected_percent: 20,
      unicast_percent: 50,
      broadcast_percent: 20,
      error_percent: 10,
      frames: -1
  };

  // COMMON STEPS
  task automatic release_reset();
    @(posedge clk);
    #(CLOCK_PERIOD * 0.4);
    rst_n = 1'b1;
    while (reset_edges < 3) @(posedge clk);
  endtask

  // Reset asserted between edges. The transfer set up next has its setup phase in the first cycle
  // after reset, which the check below confirms.
  task automatic apply_reset(int cycles);
    #(CLOCK_PERIOD * 0.3);
    rst_n = 1'b0;
    scoreboard.reset_epoch(cycle);
    repeat (cycles) @(posedge clk);
    #(CLOCK_PERIOD * 0.4);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  function automatic void check_first_cycle(apb_result_t result);
    if (result.setup_cycle != first_cycle) begin
      fail($sformatf(
           "testbench: setup in cycle %0d, the first cycle after reset is %0d",
           result.setup_cycle,
           first_cycle
           ));
    end
  endfunction

  task automatic drain();
    int quiet = 0;
    busy = 1'b0;
    traffic.running = 1'b0;
    pause_directed <= '0;
    setup.pause_random = 1'b0;
    stop_busy();
    while (scoreboard.outstanding != 0 && quiet < 6000) begin
      @(posedge clk);
      if (|m_axis_tvalid) quiet = 0;
      else quiet++;
    end
    repeat (200) @(posedge clk);
  endtask

  // The nets that fed the model must agree with the ports since the last reset, and every copy
  // that never left must be counted as a drop or a pushout. A frame with an ingress error may also
  // have copies refused at its first cell, which count as drops, so those loosen the drop check.
  task automatic check_against_ports();
    int value;
    int errored_copies[NUM_QUEUES];
    foreach (errored_copies[q]) errored_copies[q] = 0;
    foreach (scoreboard.frames[key]) begin
      mlw_frame frame = scoreboard.frames[key];
      if (frame.received && frame.error != ERR_NONE && frame.epoch == scoreboard.epoch) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (frame.dest[p]) errored_copies[p*NUM_CLASSES+frame.class_id]++;
        end
      end
    end
    scoreboard.close_out();
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint seen[EVENT_KINDS] = '{
          scoreboard.rx_frames[p],
          scoreboard.tx_frames[p],
          scoreboard.error_dest[p],
          scoreboard.error_length[p],
          scoreboard.error_keep[p]
      };
      for (int k = 0; k < EVENT_KINDS; k++) begin
        if (port_events[p][k] != seen[k]) begin
          fail($sformatf(
               "port %0d counter %0d: %0d events on the register block's input, %0d at the port",
               p,
               k,
               port_events[p][k],
               seen[k]
               ));
        end
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (drop_events[q] + pushout_events[q] < longint'(scoreboard.missing[q])
          || drop_events[q] + pushout_events[q] > longint'(scoreboard.missing[q] + errored_copies[q]))
      begin
        fail($sformatf(
             "queue %0d: %0d drop and %0d pushout events, but %0d copies never left and %0d were errored",
             q,
             drop_events[q],
             pushout_events[q],
             scoreboard.missing[q],
             errored_copies[q]
             ));
      end
    end
    u_ports.read_register(REG_FREE_CELLS, value);
    if (value != NUM_CELLS) fail($sformatf("FREE_CELLS reads %0d after the drain", value));
    u_ports.read_register(REG_FREE_ENTRIES, value);
    if (value != NUM_CELLS) fail($sformatf("FREE_ENTRIES reads %0d after the drain", value));
  endtask

  task automatic finish_test();
    drain();
    read_all();
    check_against_ports();
    if (!replicator_drained) fail("replicator: frames still pending after the drain");
    figure("register block events", $sformatf(
           "%0d drops, %0d pushouts, at most %0d counter events in one cycle",
           sum(
               drop_events
           ),
           sum(
               pushout_events
           ),
           busiest_cycle
           ));
    figure("replicator hand-offs and appends", $sformatf(
           "%0d frames (%0d protected), %0d appends, %0d of %0d cycles with a frame waiting had one",
           replicator_frames,
           replicator_protected_frames,
           replicator_appends,
           replicator_waiting_appends,
           replicator_waiting_cycles
           ));
    figure("protected appends between two copies of another frame", $sformatf(
           "%0d", replicator_overtakes));
    $display("RESULT %s PASS", test_name);
    $finish;
  endtask

  function automatic longint sum(longint values[NUM_QUEUES]);
    longint total = 0;
    foreach (values[i]) total += values[i];
    return total;
  endfunction

  // REGISTER TESTS
  task automatic test_reset();
    check_configuration(configuration(), "after reset");
    read_all();

    write_random_configuration();
    start_busy(PROFILE_BUSY);
    repeat (2000) @(posedge clk);
    read_all();

    // Reset in the access phase of a write, under traffic
    u_ports.u_apb.begin_transfer(1'b1, REG_CONTROL, 0);
    #(CLOCK_PERIOD * 0.3);
    rst_n = 1'b0;
    traffic_enable = 1'b0;
    scoreboard.reset_epoch(cycle);
    repeat (4) @(posedge clk);
    u_ports.u_apb.end_burst();
    repeat (2) @(posedge clk);
    #(CLOCK_PERIOD * 0.4);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    traffic_enable <= 1'b1;
    repeat (2) @(posedge clk);
    check_configuration(configuration(), "after reset under traffic");
    repeat (40) @(posedge clk);
    read_all();
    busy = 1'b0;
  endtask

  task automatic test_read_write();
    location_t order[$];
    int values[7] = '{0, 1, QUANTUM_MIN - 1, QUANTUM_MIN, QUANTUM_MIN + 1, 'hFFFF, 'h1_07FF};
    foreach (registers.locations[i]) begin
      if (registers.access(registers.locations[i].name) == ACCESS_RW) begin
        order.push_back(registers.locations[i]);
      end
    end
    start_busy(PROFILE_BUSY);
    repeat (3) begin
      order.shuffle();
      foreach (order[i]) check_write(order[i].offset, random_data(order[i]));
      order.shuffle();
      foreach (order[i]) check_read(order[i].offset);
    end
    foreach (order[i]) check_write(order[i].offset, 32'hFFFF_FFFF);
    foreach (order[i]) check_read(order[i].offset);
    foreach (order[i]) check_write(order[i].offset, 32'h0);
    read_all();

    // QUANTUM at and around its floor
    for (int c = 0; c < NUM_CLASSES; c++) begin
      foreach (values[k]) begin
        check_write(offset_of(MAP_QUANTUM, c), values[k]);
        check_read(offset_of(MAP_QUANTUM, c));
      end
    end

    // Byte address bits 1:0 are ignored
    for (int low = 1; low < 4; low++) begin
      check_write(offset_of(MAP_CONTROL, 0) + low, low & 1);
      check_read(offset_of(MAP_CONTROL, 0) + low);
      check_write(offset_of(MAP_RESERVE, NUM_QUEUES - 1) + low, 100 + low);
      check_read(offset_of(MAP_RESERVE, NUM_QUEUES - 1) + low);
    end
    restore_configuration();
  endtask

  task automatic test_errors();
    location_t location;
    write_random_configuration();
    start_busy(PROFILE_BUSY);
    repeat (500) @(posedge clk);

    // Every word address, read
    for (int address = 0; address < 'h10000; address += 4) begin
      check_read(address | rng.range(0, 3));
    end

    // Every unmapped word address and every read-only register, written
    for (int address = 0; address < 'h10000; address += 4) begin
      if (!registers.decode(
              address, location
          ) || registers.access(
              location.name
          ) == ACCESS_RO) begin
        check_write(address | rng.range(0, 3), rng.next32());
      end
    end
    check_configuration(configuration(), "after refused writes");
    read_all();
    restore_configuration();
  endtask

  task automatic test_first_access();
    apb_result_t result;
    int control = offset_of(MAP_CONTROL, 0);
    int queue_index = rng.range(0, NUM_QUEUES - 1);
    int port = rng.range(0, NUM_PORTS - 1);

    // Read set up in the first cycle after reset
    write_random_configuration();
    apply_reset(3);
    bus_call(BUS_CHECK_READ, offset_of(MAP_ID, 0), 0, result);
    check_first_cycle(result);
    check_read(control);

    // Write set up in the first cycle after reset
    apply_reset(3);
    bus_call(BUS_CHECK_WRITE, control, 0, result);
    check_first_cycle(result);
    check_read(control);
    check_write(control, 1);

    // Counter clears in the first cycle after reset, with events from that cycle on
    start_busy(PROFILE_BUSY);
    repeat (1000) @(posedge clk);
    apply_reset(3);
    bus_call(BUS_CHECK_WRITE, offset_of(MAP_DROP_COUNT, queue_index), 0, result);
    check_first_cycle(result);
    check_write(offset_of(MAP_RX_FRAMES, port), 0);
    check_read(offset_of(MAP_DROP_COUNT, queue_index));
    repeat (500) @(posedge clk);
    read_all();

    // Statistic reads set up in the first cycle after reset, under traffic
    repeat (1000) @(posedge clk);
    apply_reset(3);
    bus_call(BUS_CHECK_READ, offset_of(MAP_PUSHOUT_COUNT, queue_index), 0, result);
    check_first_cycle(result);
    check_read(offset_of(MAP_DROP_COUNT, queue_index));
    check_read(offset_of(MAP_WATERMARK, queue_index));
    repeat (500) @(posedge clk);
  endtask

  // One frame of each event kind on its own, then a broadcast refused by every destination
  task automatic single_events(int source, int target);
    mlw_frame frame;
    traffic.paced = 1'b0;
    traffic_enable <= 1'b1;
    traffic.add_directed(traffic.make_frame(source, 64, 0, 1 << target));
    wait_sent();
    frame = traffic.make_frame(source, 64, 0, 0);
    frame.intended_error = ERR_DEST;
    traffic.add_directed(frame);
    frame = traffic.make_frame(source, FRAME_MAX_BYTES + 1, 0, 1 << target);
    frame.intended_error = ERR_LENGTH;
    traffic.add_directed(frame);
    frame = traffic.make_frame(source, 64, 0, 1 << target);
    frame.intended_error = ERR_KEEP;
    frame.keep_fault_beat = 2;
    frame.keep_fault_value = 8'h00;
    traffic.add_directed(frame);
    wait_sent();
    read_all();

    // In the small build tail-drop mode refuses every frame that is not exempt
    check_write(REG_CONTROL, 0);
    traffic.add_directed(traffic.make_frame(source, 64, 0, (1 << NUM_PORTS) - 1));
    wait_sent();
    check_write(REG_CONTROL, 1);
    read_all();
  endtask

  // Copies that were dropped never leave, so the wait ends after a quiet spell
  task automatic wait_sent();
    int quiet = 0;
    repeat (4) @(posedge clk);
    foreach (traffic.directed[p]) while (traffic.directed[p].items.size() != 0) @(posedge clk);
    while (ingress_idle != '1) @(posedge clk);
    while (scoreboard.outstanding != 0 && quiet < 1000) begin
      @(posedge clk);
      if (|m_axis_tvalid) quiet = 0;
      else quiet++;
    end
    repeat (20) @(posedge clk);
  endtask

  // A paused queue fills until pushout takes its head frames
  task automatic pushout_burst(int port, int frames);
    int source = (port + 1) % NUM_PORTS;
    pause_directed[port] <= 1'b1;
    traffic.paced = 1'b0;
    traffic_enable <= 1'b1;
    for (int i = 0; i < frames; i++) begin
      traffic.add_directed(traffic.make_frame(source, 64, 0, 1 << port));
    end
    repeat (4) @(posedge clk);
    foreach (traffic.directed[p]) while (traffic.directed[p].items.size() != 0) @(posedge clk);
    while (ingress_idle != '1) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic test_statistics();
    int queue_index;
    int port;
    longint pushouts_before;

    // Each event alone
    single_events(rng.range(0, NUM_PORTS - 1), rng.range(0, NUM_PORTS - 1));
    port = rng.range(0, NUM_PORTS - 1);
    pushouts_before = sum(pushout_events);
    pushout_burst(port, 3 * NUM_CELLS);
    if (sum(pushout_events) == pushouts_before) fail("testbench: the paused queue saw no pushout");
    read_all();
    pause_directed <= '0;
    wait_sent();
    read_all();

    // Every port at once, unpaced and with equal frames, and broadcasts refused in tail drop
    traffic.paced = 1'b0;
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        traffic.add_directed(traffic.make_frame(p, 64, 0, 1 << ((p + round) % NUM_PORTS)));
      end
    end
    wait_sent();
    check_write(REG_CONTROL, 0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      traffic.add_directed(traffic.make_frame(p, 64, 0, (1 << NUM_PORTS) - 1));
    end
    wait_sent();
    check_write(REG_CONTROL, 1);
    read_all();
    if (busiest_cycle < 2) fail("testbench: no two counter events met in one cycle");

    // Clears while counting
    queue_index = rng.range(0, NUM_QUEUES - 1);
    port = rng.range(0, NUM_PORTS - 1);
    start_busy(PROFILE_BUSY);
    setup.pause_random = 1'b1;
    repeat (2000) @(posedge clk);
    for (int round = 0; round < 40; round++) begin
      check_write(offset_of(MAP_DROP_COUNT, queue_index), rng.next32());
      check_read(offset_of(MAP_DROP_COUNT, queue_index));
      check_write(offset_of(MAP_PUSHOUT_COUNT, queue_index), rng.next32());
      check_write(offset_of(MAP_RX_FRAMES, port), rng.next32());
      check_write(offset_of(MAP_ERROR_KEEP, port), rng.next32());
      check_read(offset_of(MAP_PUSHOUT_COUNT, queue_index));
      check_read(offset_of(MAP_RX_FRAMES, port));
      repeat (rng.range(0, 40)) @(posedge clk);
    end
    setup.pause_random = 1'b0;
    stop_busy();
    read_all();

    // Watermark under a burst, with a write in the middle of it
    port = rng.range(0, NUM_PORTS - 1);
    queue_index = port * NUM_CLASSES;
    fork
      pushout_burst(port, NUM_CELLS);
      begin
        int offset = offset_of(MAP_WATERMARK, queue_index);
        repeat (10) begin
          check_read(offset);
          repeat (rng.range(0, 8)) @(posedge clk);
        end
        check_write(offset, 0);
        repeat (5) check_read(offset);
      end
    join
    check_read(offset_of(MAP_WATERMARK, queue_index));
    pause_directed <= '0;
    wait_sent();
    check_read(offset_of(MAP_WATERMARK, queue_index));
    check_write(offset_of(MAP_WATERMARK, queue_index), 0);
    check_read(offset_of(MAP_WATERMARK, queue_index));
  endtask

  task automatic test_header();
    int index = 0;
    int offset;
    int reset_value;
    int field_mask;
    int access;
    location_t location;
    apb_result_t result;

    while (mlw_csr_header_register(
        index,
        NUM_PORTS,
        NUM_CLASSES,
        NUM_CELLS,
        int'(EXACT_VICTIM),
        offset,
        reset_value,
        field_mask,
        access
    ) != 0) begin
      string name = mlw_csr_header_name(index, NUM_PORTS, NUM_CLASSES, NUM_CELLS);
      if (!registers.decode(offset, location) || registers.location_name(location) != name) begin
        fail($sformatf("header %s at 0x%04x is not that register of the map", name, offset));
      end
      if (access != int'(registers.access(location.name))) begin
        fail($sformatf("header %s access %0d differs from the map", name, access));
      end

      transfer(1'b0, offset, 0, result);
      if (result.error || result.data !== reset_value) begin
        fail($sformatf(
             "%s at 0x%04x read 0x%08x error %b, header reset 0x%08x",
             name,
             offset,
             result.data,
             result.error,
             reset_value
             ));
      end
      if ((result.data & ~field_mask) != 0) begin
        fail($sformatf(
             "%s read 0x%08x outside the header fields 0x%08x", name, result.data, field_mask));
      end

      case (access)
        0: check_write(offset, ~reset_value);
        1: begin
          check_write(offset, 32'hFFFF_FFFF);
          transfer(1'b0, offset, 0, result);
          if (result.error || result.data !== field_mask) begin
            fail($sformatf(
                 "%s read 0x%08x after an all-ones write, header fields 0x%08x",
                 name,
                 result.data,
                 field_mask
                 ));
          end
          check_write(offset, reset_value);
        end
        default: begin
          check_write(offset, 32'hFFFF_FFFF);
          transfer(1'b0, offset, 0, result);
          if (result.error || result.data !== 0) begin
            fail($sformatf("%s read 0x%08x after a clear", name, result.data));
          end
        end
      endcase
      index++;
    end
    if (index != registers.locations.size()) begin
      fail($sformatf("header names %0d registers, the map %0d", index, registers.locations.size()));
    end
    figure("registers of the C header checked", $sformatf("%0d", index));
    read_all();
  endtask

  task automatic test_random();
    location_t location;
    start_busy(PROFILE_BUSY);
    for (int step = 0; step < 1500; step++) begin
      int pick = rng.range(0, 99);
      if (rng.chance(3)) begin
        profile.load_percent = rng.range(10, 100);
        profile.protected_percent = rng.range(0, 100);
        profile.unicast_percent = rng.range(0, 100);
        profile.broadcast_percent = rng.range(0, 100 - profile.unicast_percent);
        profile.error_percent = rng.range(0, 30);
        traffic.load_percent = profile.load_percent;
        setup.pause_random = rng.chance(50);
      end
      location = registers.locations[rng.range(0, registers.locations.size()-1)];
      if (pick < 55) begin
        check_read(location.offset);
      end else if (pick < 85) begin
        check_write(location.offset, random_data(location));
      end else begin
        int address = rng.range(0, 'hFFFF);
        if (rng.chance(50)) check_read(address);
        else if (registers.decode(address, location)) check_write(address, random_data(location));
        else check_write(address, rng.next32());
      end
      repeat (rng.range(0, 3)) @(posedge clk);
    end
    restore_configuration();
  endtask

  // COUNTER SATURATION
  // A counter is loaded close to the top behind the bus, and the rest comes from the ports.
  task automatic deposit(int address, longint unsigned value);
    location_t location;
    if (!registers.decode(address, location))
      fail($sformatf("testbench: no counter at %04h", address));
    @(negedge clk);
    deposit_address = address;
    deposit_value   = int'(value);
    deposit_request = !deposit_request;
    // Loaded in the middle of this cycle, so the event of the cycle before still lands on it
    registers.deposit(location, cycle - 1, value);
    @(posedge clk);
  endtask

  task automatic expect_counter(int address, longint unsigned expected, string what);
    apb_result_t result;
    check_read(address);
    transfer(1'b0, address, 0, result);
    if (result.error || longint'(unsigned'(result.data)) != expected) begin
      fail($sformatf("%s: %04h reads %08x, expected %08x", what, address, result.data, expected));
    end
  endtask

  task automatic test_saturation();
    int source = rng.range(0, NUM_PORTS - 1);
    int target = (source + 1 + rng.range(0, NUM_PORTS - 2)) % NUM_PORTS;
    int drop_queue = target * NUM_CLASSES;
    int push_port = (target + 1) % NUM_PORTS;
    int push_queue = push_port * NUM_CLASSES;
    int port_counters[EVENT_KINDS];
    int start_value = 32'hFFFF_FFFD;
    int counters[$];
    mlw_frame frame;

    foreach (port_counters[k]) begin
      port_counters[k] = port_register((k == 1) ? target : source, 4 * k);
      counters.push_back(port_counters[k]);
    end
    counters.push_back(REG_DROP_COUNT + 4 * drop_queue);
    counters.push_back(REG_PUSHOUT_COUNT + 4 * push_queue);

    // Three events short of the top
    foreach (counters[i]) begin
      deposit(counters[i], longint'(unsigned'(start_value)));
      expect_counter(counters[i], longint'(unsigned'(start_value)), "after the load");
    end

    // Six events of each kind, so each counter passes the top by three
    traffic.paced = 1'b0;
    traffic_enable <= 1'b1;
    for (int i = 0; i < 6; i++) begin
      traffic.add_directed(traffic.make_frame(source, 64 + i, 0, 1 << target));
      frame = traffic.make_frame(source, 64, 0, 0);
      frame.intended_error = ERR_DEST;
      traffic.add_directed(frame);
      frame = traffic.make_frame(source, FRAME_MAX_BYTES + 1 + i, 0, 1 << target);
      frame.intended_error = ERR_LENGTH;
      traffic.add_directed(frame);
      frame = traffic.make_frame(source, 64, 0, 1 << target);
      frame.intended_error = ERR_KEEP;
      frame.keep_fault_beat = 1;
      frame.keep_fault_value = 8'h01;
      traffic.add_directed(frame);
    end
    wait_sent();
    check_write(REG_CONTROL, 0);
    repeat (6) traffic.add_directed(traffic.make_frame(source, 64, 0, 1 << target));
    wait_sent();
    check_write(REG_CONTROL, 1);
    pushout_burst(push_port, 3 * NUM_CELLS);
    if (pushout_events[push_queue] < 6) begin
      fail(
          $sformatf(
          "testbench: %0d pushouts of queue %0d, six needed", pushout_events[push_queue], push_queue
          ));
    end
    pause_directed <= '0;
    wait_sent();
    foreach (counters[i]) expect_counter(counters[i], COUNT_TOP, "past the top");

    // More events leave it at the top
    traffic.add_directed(traffic.make_frame(source, 64, 0, 1 << target));
    wait_sent();
    expect_counter(port_counters[0], COUNT_TOP, "RX_FRAMES at the top after one more frame");
    expect_counter(port_counters[1], COUNT_TOP, "TX_FRAMES at the top after one more frame");

    // A clear at the top, quiet and then under events
    foreach (counters[i]) begin
      check_write(counters[i], 32'h1234_5678);
      expect_counter(counters[i], 0, "after a clear at the top");
    end
    foreach (counters[i]) deposit(counters[i], COUNT_TOP);
    start_busy(PROFILE_BUSY);
    setup.pause_random = 1'b1;
    repeat (1000) @(posedge clk);
    foreach (counters[i]) begin
      check_read(counters[i]);
      check_write(counters[i], 0);
      check_read(counters[i]);
    end
    repeat (500) @(posedge clk);
    foreach (counters[i]) check_read(counters[i]);

    // From zero again, the ports give the count
    drain();
    foreach (counters[i]) check_write(counters[i], 0);
    for (int i = 0; i < 3; i++)
      traffic.add_directed(traffic.make_frame(source, 64, 0, 1 << target));
    wait_sent();
    expect_counter(port_counters[0], 3, "RX_FRAMES three frames after a clear");
    expect_counter(port_counters[1], 3, "TX_FRAMES three frames after a clear");
    figure("counters taken past the top", $sformatf(
           "%0d, each loaded at %08h", counters.size(), start_value));
  endtask

  function automatic int port_register(int port, int offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * port + offset;
  endfunction

  // REPLICATOR TESTS
  task automatic test_replicator(int frames, int load_percent, int protected_percent,
                                 int broadcast_percent, int unicast_percent, int resets);
    profile_t mix = '{
        load_percent: load_percent,
        unpaced: load_percent >= 100,
        min_length: 16,
        max_length: (load_percent >= 100) ? 64 : 256,
        protected_percent: protected_percent,
        unicast_percent: unicast_percent,
        broadcast_percent: broadcast_percent,
        error_percent: 0,
        frames: -1
    };
    if (load_percent >= 100) begin
      foreach (setup.sink_mode[p]) setup.sink_mode[p] = SINK_PLAIN;
      setup.plain_ready_percent = 100;
    end
    watchdog_limit = longint'(frames) * 400 + 200_000;

    // Resets under traffic first, then the counted run
    for (int round = 0; round < resets; round++) begin
      start_busy(mix);
      repeat (rng.range(500, 3000)) @(posedge clk);
      #(CLOCK_PERIOD * 0.3);
      rst_n = 1'b0;
      traffic_enable = 1'b0;
      busy = 1'b0;
      scoreboard.reset_epoch(cycle);
      foreach (traffic.directed[p]) traffic.directed[p].items.delete();
      repeat (rng.range(1, 4)) @(posedge clk);
      #(CLOCK_PERIOD * 0.4);
      rst_n = 1'b1;
      repeat (3) @(posedge clk);
    end

    mix.frames = (frames + NUM_PORTS - 1) / NUM_PORTS;
    start_busy(mix);
    while (!busy_done()) @(posedge clk);
    if (protected_percent > 0 && replicator_protected_frames == 0) begin
      fail("testbench: no protected-class frame reached the replicator");
    end
  endtask

  // TEST SELECTION
  initial begin
    rst_n = 1'b1;
    traffic_enable = 1'b0;
    pause_directed = '0;
    busy = 1'b0;
    bounded_reserves = 1'b0;
    deposit_request = 1'b0;
    deposit_address = 0;
    deposit_value = 0;
    watchdog_limit = 2_000_000;
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "none";
    test_name = {BUILD_NAME, "_", test};
    rng = new(longint'(seed) + 5);
    setup = new(NUM_PORTS);
    scoreboard = new(NUM_PORTS, NUM_CLASSES);
    traffic = new(NUM_PORTS, NUM_CLASSES, seed, scoreboard);
    registers = new(NUM_PORTS, NUM_CLASSES, NUM_CELLS, EXACT_VICTIM);
    $display("%s: seed %0d", test_name, seed);

    armed = 1'b0;
    #1;
    rst_n = 1'b0;

    // Random initial state can hide the first asynchronous edge, so the quiet-in-reset checks
    // start after one clock edge in reset.
    @(posedge clk);
    armed <= 1'b1;
    repeat (3) @(posedge clk);
    release_reset();

    case (test)
      "csr_reset": test_reset();
      "csr_read_write": test_read_write();
      "csr_errors": test_errors();
      "csr_first_access": test_first_access();
      "csr_statistics": test_statistics();
      "csr_header": test_header();
      "csr_random": test_random();
      "csr_errors_bounded": begin
        bounded_reserves = 1'b1;
        test_errors();
      end
      "csr_random_bounded": begin
        bounded_reserves = 1'b1;
        test_random();
      end
      "csr_saturation": test_saturation();
      "replicator_basic": test_replicator(2000, 30, 25, 20, 40, 0);
      "replicator_mixed": test_replicator(3000, 60, 40, 30, 40, 2);
      "replicator_saturated": test_replicator(3000, 100, 25, 40, 20, 0);
      "replicator_protected": test_replicator(3000, 60, 50, 30, 40, 0);
      "replicator_sparse": test_replicator(1000, 5, 30, 20, 40, 0);
      "replicator_reset": test_replicator(1000, 80, 25, 20, 40, 3);
      default: fail($sformatf("no test named %s", test));
    endcase
    finish_test();
  end

endmodule
