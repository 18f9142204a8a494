task automatic apb_access(logic write, logic [15:0] address, logic [31:0] write_data,
                          output logic [31:0] read_data, output logic error);
  int   cycles;
  logic done;
  cycles = 0;
  done = 1'b0;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = address;
  pwdata = write_data;
  next_cycle();
  penable = 1'b1;
  while (!done) begin
    @(negedge clk);
    done = (pready === 1'b1);
    if (!done && pready !== 1'b0) begin
      $display("ERROR %0t: pready %b in the access phase", $time, pready);
      errors++;
    end
    read_data = prdata;
    error = pslverr;
    cycles++;
    next_cycle();
    if (cycles > 16) begin
      $display("FAIL gate-level check, APB access to %h never completed", address);
      $finish;
    end
  end
  if (cycles != 2) begin
    $display("ERROR APB access to %h took %0d access cycles, not 2", address, cycles);
    errors++;
  end
  psel = 1'b0;
  penable = 1'b0;
endtask

task automatic apb_check_read(logic [15:0] address, logic [31:0] expected, logic expected_error,
                              string name);
  logic [31:0] read_data;
  logic error;
  apb_access(1'b0, address, '0, read_data, error);
  if (read_data !== expected || error !== expected_error) begin
    $display("ERROR read of %s at %h: data %h pslverr %b, expected %h and %b", name, address,
             read_data, error, expected, expected_error);
    errors++;
  end
endtask
