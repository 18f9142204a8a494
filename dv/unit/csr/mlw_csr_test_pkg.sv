// APB driver, event stimulus and tests of the register block unit testbench.
package mlw_csr_test_pkg;

  import mlw_pkg::*;
  import mlw_csr_tb_pkg::*;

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

  localparam int WATCHDOG_CYCLES = 400_000;

  // verilator lint_off DECLFILENAME
  // The driver and the test classes live in the test package.

  typedef struct {
    int port_percent;
    int drop_percent;
    int broadcast_percent;
    int pushout_percent;
    int done_percent;
    int fixed_queue;  // -1: any queue
    int length_percent;
    int status_percent;
  } traffic_t;

  localparam traffic_t TRAFFIC_BUSY = '{20, 40, 20, 40, 70, -1, 30, 20};

  // Configuration outputs as seen in one cycle
  typedef struct {
    bit pushout_enable;
    int class_limit[MAX_CLASSES];
    int quantum[MAX_CLASSES];
    int reserve[MAX_QUEUES];
  } configuration_t;

  typedef struct {
    logic [31:0] data;
    logic error;
    longint setup_cycle;
    longint complete_cycle;
    configuration_t outputs;  // outputs in the cycle that completes the transfer
  } apb_result_t;

  // APB DRIVER
  // Every task is called and returns one time step after a rising edge of the clock.
  class mlw_apb_driver;
    virtual mlw_csr_if vif;
    // verilator lint_off UNUSEDSIGNAL
    // Read by the test class, which the lint does not follow.
    string failure;
    // verilator lint_on UNUSEDSIGNAL

    function new(virtual mlw_csr_if harness);
      vif = harness;
    endfunction

    task step();
      @(posedge vif.clk);
      #1;
    endtask

    function void idle();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 1'($urandom());
      vif.paddr = APB_ADDR_W'($urandom());
      vif.pwdata = $urandom();
    endfunction

    function configuration_t configuration();
      configuration_t value;
      value.pushout_enable = vif.csr_pushout_enable;
      foreach (value.class_limit[c]) value.class_limit[c] = int'(vif.csr_class_limit[c]);
      foreach (value.quantum[c]) value.quantum[c] = int'(vif.csr_quantum[c]);
      foreach (value.reserve[q]) value.reserve[q] = int'(vif.csr_reserve[q]);
      return value;
    endfunction

    // Returns with failure set when the slave breaks the one-wait-state timing.
    task transfer(bit write, int address, logic [31:0] write_data, output apb_result_t result);
      int waits = 0;
      failure = "";
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = APB_ADDR_W'(address);
      vif.pwdata = write ? write_data : $urandom();
      result.setup_cycle = vif.cycle;
      @(negedge vif.clk);
      if (vif.pready !== 1'b0) failure = "PREADY high in the setup phase";
      step();
      vif.penable = 1;
      forever begin
        @(negedge vif.clk);
        if (vif.pready === 1'b1) break;
        if (vif.pready !== 1'b0) failure = "PREADY unknown";
        if (vif.pslverr !== 1'b0) failure = "PSLVERR without PREADY";
        waits++;
        if (waits > 1) begin
          failure = $sformatf("no PREADY within one wait state at 0x%04x", address);
          return;
        end
        step();
      end
      if (waits != 1) failure = $sformatf("PREADY without the wait state at 0x%04x", address);
      result.complete_cycle = vif.cycle;
      result.data = vif.prdata;
      result.error = vif.pslverr;
      result.outputs = configuration();
      step();
      idle();
    endtask
  endclass

  // TESTS
  class mlw_csr_test;
    virtual mlw_csr_if vif;
    mlw_apb_driver driver;
    mlw_csr_model model;
    string build_name;
    string test_kind;
    string test_name;
    int num_ports;
    int num_classes;
    int num_cells;
    int num_queues;
    bit exact_victim;
    bit traffic_running;
    traffic_t background;

    function new(virtual mlw_csr_if harness, string build, int ports, int classes, int cells,
                 bit exact);
      vif = harness;
      build_name = build;
      num_ports = ports;
      num_classes = classes;
      num_cells = cells;
      num_queues = ports * classes;
      exact_victim = exact;
      driver = new(vif);
      model = new(ports, classes, cells, exact);
    endfunction

    // REPORTING
    function void fail(string reason);
      $display("RESULT %s FAIL %s", test_name, reason);
      $fatal(1, "%s", reason);
    endfunction

    task step();
      driver.step();
    endtask

    // STIMULUS
    function bit chance(int percent);
      return $urandom_range(99) < percent;
    endfunction

    function status_t random_status();
      return
      '{
          free_cells: $urandom_range(num_cells),
          free_entries: $urandom_range(num_cells),
          held_cells: $urandom_range(num_cells),
          held_entries: $urandom_range(num_cells),
          max_queue: $urandom_range(num_queues - 1),
          max_key: $urandom_range(num_cells)
      }
      ;
    endfunction

    function void drive_status(status_t value);
      vif.buffer_free_cells = COUNT_W'(value.free_cells);
      vif.queue_free_entries = COUNT_W'(value.free_entries);
      vif.admission_csr_held_cells = COUNT_W'(value.held_cells);
      vif.admission_csr_held_entries = COUNT_W'(value.held_entries);
      vif.admission_csr_max_queue = QUEUE_W'(value.max_queue);
      vif.admission_csr_max_key = COUNT_W'(value.max_key);
      model.status_change(value, vif.cycle);
    endfunction

    function void drive_length(int queue_index, int value);
      vif.queue_length[queue_index] = COUNT_W'(value);
      model.length_change(queue_index, value, vif.cycle);
    endfunction

    // Sets every event input for the current cycle and tells the model.
    function void drive_events(port_map_t rx, port_map_t tx, port_map_t destination,
                               port_map_t length, port_map_t keep, bit drop_valid, int drop_class,
                               port_map_t drop_copies, bit response_valid, bit response_done,
                               int response_queue);
      port_map_t present = port_map_t'((32'd1 << num_ports) - 1);
      vif.ingress_csr_frame = rx & present;
      vif.egress_csr_frame = tx & present;
      vif.ingress_csr_error_destination = destination & present;
      vif.ingress_csr_error_length = length & present;
      vif.ingress_csr_error_keep = keep & present;
      vif.admission_csr_drop_valid = drop_valid;
      vif.admission_csr_drop_class = CLASS_W'(drop_class);
      vif.admission_csr_drop_copies = drop_copies & present;
      vif.queue_admission_response_valid = response_valid;
      vif.queue_admission_response_done = response_done;
      vif.queue_admission_response_queue = QUEUE_W'(response_queue);
      for (int port = 0; port < num_ports; port++) begin
        if (rx[port]) model.port_event(port, 0, vif.cycle);
        if (tx[port]) model.port_event(port, 1, vif.cycle);
        if (destination[port]) model.port_event(port, 2, vif.cycle);
        if (length[port]) model.port_event(port, 3, vif.cycle);
        if (keep[port]) model.port_event(port, 4, vif.cycle);
        if (drop_valid && drop_copies[port]) begin
          model.drop_event(port * num_classes + drop_class, vif.cycle);
        end
      end
      if (response_valid && response_done) model.pushout_event(response_queue, vif.cycle);
    endfunction

    function port_map_t random_ports(int percent);
      port_map_t ports = '0;
      for (int port = 0; port < num_ports; port++) ports[port] = chance(percent);
      return ports;
    endfunction

    function void drive_quiet();
      drive_events('0, '0, '0, '0, '0, 1'b0, $urandom_range(num_classes - 1), random_ports(50),
                   1'b0, 1'($urandom()), $urandom_range(num_queues - 1));
    endfunction

    // One cycle of random events. Fields under a low valid carry junk on purpose.
    function void drive_traffic_cycle(traffic_t traffic);
      port_map_t copies;
      int queue_index;
      int drop_class;
      queue_index = (traffic.fixed_queue >= 0) ? traffic.fixed_queue :
          $urandom_range(num_queues - 1);
      drop_class = (traffic.fixed_queue >= 0) ? traffic.fixed_queue % num_classes :
          $urandom_range(num_classes - 1);
      copies = chance(traffic.broadcast_percent) ? '1 : random_ports(50);
      drive_events(random_ports(traffic.port_percent), random_ports(traffic.port_percent),
                   random_ports(traffic.port_percent), random_ports(traffic.port_percent),
                   random_ports(traffic.port_percent), chance(traffic.drop_percent), drop_class,
                   copies, chance(traffic.pushout_percent), chance(traffic.done_percent),
                   queue_index);
      if (chance(traffic.length_percent)) drive_length(queue_index, $urandom_range(num_cells));
      if (chance(traffic.status_percent)) drive_status(random_status());
    endfunction

    task run_traffic(int cycles, traffic_t traffic);
      repeat (cycles) begin
        drive_traffic_cycle(traffic);
        step();
      end
      drive_quiet();
    endtask

    // Background traffic for tests that interleave it with bus accesses
    task background_loop();
      forever begin
        @(posedge vif.clk);
        #1;
        if (traffic_running) drive_traffic_cycle(background);
      end
    endtask

    // The flag changes at a falling edge, so the loop and the caller never drive the same cycle.
    task start_traffic(traffic_t traffic);
      @(negedge vif.clk);
      background = traffic;
      traffic_running = 1;
      step();
    endtask

    task stop_traffic();
      @(negedge vif.clk);
      traffic_running = 0;
      step();
      drive_quiet();
    endtask

    // MODEL CHECKS
    function void check_configuration(configuration_t value, string where);
      if (value.pushout_enable !== model.pushout_enable) begin
        fail($sformatf(
             "csr_pushout_enable %0d, expected %0d %s",
             value.pushout_enable,
             model.pushout_enable,
             where
             ));
      end
      for (int c = 0; c < num_classes; c++) begin
        if (value.class_limit[c] != model.class_limit[c]) begin
          fail($sformatf(
               "csr_class_limit[%0d] %0d, expected %0d %s",
               c,
               value.class_limit[c],
               model.class_limit[c],
               where
               ));
        end
        if (value.quantum[c] != model.quantum[c]) begin
          fail($sformatf(
               "csr_quantum[%0d] %0d, expected %0d %s", c, value.quantum[c], model.quantum[c], where
               ));
        end
      end
      for (int q = 0; q < num_queues; q++) begin
        if (value.reserve[q] != model.reserve[q]) begin
          fail($sformatf(
               "csr_reserve[%0d] %0d, expected %0d %s", q, value.reserve[q], model.reserve[q], where
               ));
        end
      end
    endfunction

    task transfer(bit write, int address, logic [31:0] data, output apb_result_t result);
      driver.transfer(write, address, data, result);
      if (driver.failure != "") fail(driver.failure);
    endtask

    task check_read(int address);
      apb_result_t result;
      int unsigned expected;
      bit expected_error;
      transfer(1'b0, address, '0, result);
      model.read(address, result.setup_cycle, expected, expected_error);
      if (result.error !== expected_error || result.data !== expected) begin
        fail($sformatf(
             "read 0x%04x returned 0x%08x error %b, expected 0x%08x error %0d",
             address,
             result.data,
             result.error,
             expected,
             expected_error
             ));
      end
    endtask

    // The outputs must hold their old value up to the completing edge and change at it.
    task check_write(int address, int unsigned data);
      apb_result_t result;
      bit expected_error;
      transfer(1'b1, address, data, result);
      check_configuration(result.outputs, "in the cycle that completes a write");
      model.write(address, data, result.complete_cycle, expected_error);
      if (result.error !== expected_error) begin
        fail($sformatf(
             "write 0x%04x answered error %b, expected %0d", address, result.error, expected_error
             ));
      end
      check_configuration(driver.configuration(), $sformatf("after the write of 0x%04x", address));
    endtask

    task read_all();
      foreach (model.locations[i]) check_read(model.locations[i].offset);
    endtask

    task apply_reset(int cycles);
      vif.rst_n = 0;
      driver.idle();
      repeat (cycles) begin
        @(negedge vif.clk);
        if (vif.pready !== 1'b0) fail("PREADY high in reset");
        step();
      end
      vif.rst_n = 1;
      model.reset(vif.cycle);
    endtask

    function location_t find(register_e name, int index);
      foreach (model.locations[i]) begin
        if (model.locations[i].name == name && model.locations[i].index == index) begin
          return model.locations[i];
        end
      end
      fail($sformatf("no register %s[%0d]", name.name(), index));
      return model.locations[0];
    endfunction

    function int offset_of(register_e name, int index);
      location_t location = find(name, index);
      return location.offset;
    endfunction

    function int unsigned random_data(location_t location);
      if (location.name == REG_QUANTUM && chance(40)) return $urandom_range(QUANTUM_MIN);
      return $urandom();
    endfunction

    task write_random_configuration();
      foreach (model.locations[i]) begin
        if (model.access(model.locations[i].name) == ACCESS_RW) begin
          check_write(model.locations[i].offset, random_data(model.locations[i]));
        end
      end
    endtask

    // TESTS
    task test_reset();
      check_configuration(driver.configuration(), "after reset");
      read_all();

      write_random_configuration();
      run_traffic(200, TRAFFIC_BUSY);
      read_all();

      // Reset in the first access cycle of a write, under traffic
      start_traffic(TRAFFIC_BUSY);
      repeat (5) step();
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = 1;
      vif.paddr = APB_ADDR_W'(offset_of(REG_CONTROL, 0));
      vif.pwdata = 32'h0;
      step();
      vif.penable = 1;
      vif.rst_n   = 0;
      repeat (4) begin
        @(negedge vif.clk);
        if (vif.pready !== 1'b0) fail("PREADY high in reset");
        step();
      end
      driver.idle();
      repeat (3) step();
      vif.rst_n = 1;
      model.reset(vif.cycle);
      repeat (40) step();
      stop_traffic();
      check_configuration(driver.configuration(), "after reset under traffic");
      read_all();
    endtask

    task test_read_write();
      location_t order[$];
      int values[7] = '{0, 1, QUANTUM_MIN - 1, QUANTUM_MIN, QUANTUM_MIN + 1, 'hFFFF, 'h1_07FF};
      foreach (model.locations[i]) begin
        if (model.access(model.locations[i].name) == ACCESS_RW) begin
          order.push_back(model.locations[i]);
        end
      end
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

      // QUANTUM at and around its minimum
      for (int c = 0; c < num_classes; c++) begin
        foreach (values[k]) begin
          check_write(offset_of(REG_QUANTUM, c), values[k]);
          check_read(offset_of(REG_QUANTUM, c));
        end
      end

      // Byte address bits 1:0 are ignored
      for (int low = 1; low < 4; low++) begin
        check_write(offset_of(REG_CONTROL, 0) + low, low & 1);
        check_read(offset_of(REG_CONTROL, 0) + low);
        check_write(offset_of(REG_RESERVE, num_queues - 1) + low, 100 + low);
        check_read(offset_of(REG_RESERVE, num_queues - 1) + low);
      end
    endtask

    task test_errors();
      location_t location;
      write_random_configuration();
      drive_status(random_status());
      run_traffic(100, TRAFFIC_BUSY);

      // Every word address, read
      for (int address = 0; address < 'h10000; address += 4) begin
        check_read(address | $urandom_range(3));
      end

      // Every unmapped word address and every read-only register, written
      for (int address = 0; address < 'h10000; address += 4) begin
        if (!model.decode(address, location) || model.access(location.name) == ACCESS_RO) begin
          check_write(address | $urandom_range(3), $urandom());
        end
      end
      check_configuration(driver.configuration(), "after refused writes");
      read_all();
    endtask

    task test_first_access();
      int control = offset_of(REG_CONTROL, 0);
      int queue_index = $urandom_range(num_queues - 1);
      int port = $urandom_range(num_ports - 1);
      traffic_t focused = '{100, 100, 100, 100, 100, queue_index, 50, 50};

      // Read with setup in the first cycle after reset
      write_random_configuration();
      apply_reset(3);
      check_read(offset_of(REG_ID, 0));
      check_read(control);

      // Write with setup in the first cycle after reset
      apply_reset(3);
      check_write(control, 0);
      check_read(control);

      // Counter clears in the first cycle after reset, with events from that cycle on
      start_traffic(focused);
      apply_reset(3);
      check_write(offset_of(REG_DROP_COUNT, queue_index), 0);
      check_write(offset_of(REG_RX_FRAMES, port), 0);
      check_read(offset_of(REG_DROP_COUNT, queue_index));
      repeat (5) step();
      stop_traffic();
      read_all();

      // Statistic reads with setup in the first cycle after reset, under events
      start_traffic(focused);
      apply_reset(3);
      check_read(offset_of(REG_PUSHOUT_COUNT, queue_index));
      check_read(offset_of(REG_DROP_COUNT, queue_index));
      check_read(offset_of(REG_WATERMARK, queue_index));
      stop_traffic();
      read_all();
    endtask

    task test_statistics();
      int queue_index;
      int port;
      port_map_t none = '0;
      port_map_t all = '1;

      // Each event alone
      for (int kind = 0; kind < PORT_KINDS; kind++) begin
        port_map_t one = port_map_t'(1) << $urandom_range(num_ports - 1);
        drive_events(kind == 0 ? one : none, kind == 1 ? one : none, kind == 2 ? one : none,
                     kind == 3 ? one : none, kind == 4 ? one : none, 1'b0, 0, '1, 1'b0, 1'b0, 0);
        step();
      end
      drive_events(none, none, none, none, none, 1'b1, num_classes - 1,
                   port_map_t'(1) << (num_ports - 1), 1'b0, 1'b1, 0);
      step();
      drive_events(none, none, none, none, none, 1'b0, 0, none, 1'b1, 1'b1, num_queues - 1);
      step();
      drive_events(none, none, none, none, none, 1'b0, 0, none, 1'b1, 1'b0, 0);
      step();
      drive_quiet();
      step();
      read_all();

      // Every event at once, and a broadcast refused by every destination
      for (int c = 0; c < num_classes; c++) begin
        drive_events(all, all, all, all, all, 1'b1, c, all, 1'b1, 1'b1,
                     (c * num_ports) % num_queues);
        step();
      end
      drive_events(all, all, all, all, all, 1'b1, num_classes - 1, all, 1'b1, 1'b1, num_queues - 1);
      step();
      drive_quiet();
      step();
      read_all();

      // Clears while counting
      queue_index = $urandom_range(num_queues - 1);
      port = $urandom_range(num_ports - 1);
      start_traffic('{100, 100, 100, 100, 100, queue_index, 0, 0});
      repeat (6) step();
      for (int round = 0; round < 3; round++) begin
        check_write(offset_of(REG_DROP_COUNT, queue_index), $urandom());
        check_read(offset_of(REG_DROP_COUNT, queue_index));
        check_write(offset_of(REG_PUSHOUT_COUNT, queue_index), $urandom());
        check_write(offset_of(REG_RX_FRAMES, port), $urandom());
        check_write(offset_of(REG_ERROR_KEEP, port), $urandom());
        check_read(offset_of(REG_PUSHOUT_COUNT, queue_index));
        repeat ($urandom_range(3)) step();
      end
      stop_traffic();
      read_all();

      // Watermark under a burst, with a write in the middle of it
      queue_index = $urandom_range(num_queues - 1);
      fork
        watermark_burst(queue_index);
        begin
          int offset = offset_of(REG_WATERMARK, queue_index);
          repeat (10) begin
            check_read(offset);
            repeat ($urandom_range(2)) step();
          end
          check_write(offset, 0);
          repeat (5) check_read(offset);
        end
      join
      repeat (2) step();
      check_read(offset_of(REG_WATERMARK, queue_index));
      check_write(offset_of(REG_WATERMARK, queue_index), 0);
      check_read(offset_of(REG_WATERMARK, queue_index));
      drive_length(queue_index, 0);
      step();
      read_all();
    endtask

    task watermark_burst(int queue_index);
      int level = 0;
      int peak = (num_cells > 300) ? 300 : num_cells;
      while (level < peak) begin
        level += $urandom_range(1, 4);
        if (level > peak) level = peak;
        drive_length(queue_index, level);
        step();
      end
      while (level > 3) begin
        level -= $urandom_range(1, 3);
        if (level < 3) level = 3;
        drive_length(queue_index, level);
        step();
      end
      repeat (4) step();
      for (int i = 0; i < 20; i++) begin
        drive_length(queue_index, 3 + i);
        step();
      end
    endtask

    task test_header();
      int index = 0;
      int offset;
      int reset_value;
      int field_mask;
      int access;
      location_t location;
      apb_result_t result;

      while (mlw_csr_header_register(
          index,
          num_ports,
          num_classes,
          num_cells,
          int'(exact_victim),
          offset,
          reset_value,
          field_mask,
          access
      ) != 0) begin
        string name = mlw_csr_header_name(index, num_ports, num_classes, num_cells);
        if (!model.decode(offset, location) || model.location_name(location) != name) begin
          fail($sformatf("header %s at 0x%04x is not that register of the map", name, offset));
        end
        if (access != int'(model.access(location.name))) begin
          fail($sformatf("header %s access %0d differs from the map", name, access));
        end

        transfer(1'b0, offset, '0, result);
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
            transfer(1'b0, offset, '0, result);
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
            transfer(1'b0, offset, '0, result);
            if (result.error || result.data !== 0) begin
              fail($sformatf("%s read 0x%08x after a clear", name, result.data));
            end
          end
        endcase
        index++;
      end
      if (index != model.locations.size()) begin
        fail($sformatf("header names %0d registers, the map %0d", index, model.locations.size()));
      end
      read_all();
    endtask

    task test_random();
      location_t location;
      start_traffic(TRAFFIC_BUSY);
      repeat (1500) begin
        int pick = $urandom_range(99);
        if (chance(3)) begin
          background = '{
              $urandom_range(100),
              $urandom_range(100),
              $urandom_range(100),
              $urandom_range(100),
              $urandom_range(100),
              chance(50) ? $urandom_range(num_queues - 1) : -1,
              $urandom_range(100),
              $urandom_range(100)
          };
        end
        location = model.locations[$urandom_range(model.locations.size()-1)];
        if (pick < 55) begin
          check_read(location.offset);
        end else if (pick < 85) begin
          check_write(location.offset, random_data(location));
        end else begin
          int address = $urandom_range('hFFFF);
          if (chance(50)) check_read(address);
          else check_write(address, $urandom());
        end
        repeat ($urandom_range(3)) step();
      end
      stop_traffic();
      read_all();
    endtask

    task watchdog();
      repeat (WATCHDOG_CYCLES) @(posedge vif.clk);
      fail($sformatf("watchdog after %0d cycles", WATCHDOG_CYCLES));
    endtask

    // SEQUENCE
    // A build that runs no test is held in reset with quiet inputs. Reset falls after time zero so
    // that the flops see its edge whatever their initial state.
    task hold();
      vif.rst_n = 1;
      vif.queue_length = '0;
      driver.idle();
      drive_status(model.fresh_status());
      drive_quiet();
      traffic_running = 0;
      #1;
      vif.rst_n = 0;
    endtask

    task run();
      if (!$value$plusargs("test=%s", test_kind)) test_kind = "none";
      test_name = {"csr_", test_kind, "_", build_name};
      hold();
      fork
        watchdog();
        background_loop();
      join_none
      step();
      apply_reset(4);
      case (test_kind)
        "reset": test_reset();
        "read_write": test_read_write();
        "errors": test_errors();
        "first_access": test_first_access();
        "statistics": test_statistics();
        "header": test_header();
        "random": test_random();
        default: fail($sformatf("unknown test %s", test_kind));
      endcase
      repeat (4) step();
      $display("RESULT %s PASS", test_name);
      $finish;
    endtask
  endclass

endpackage
