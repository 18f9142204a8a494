module mlw_tas_time_source (
  input logic clk,
  input longint cycle,
  input longint start_time,
  output logic [63:0] time_ns
);

  // 64 MHz is 15.625 ns, so every eight cycles take five steps of 16 ns and three of 15 ns
  localparam bit [7:0] LONG_STEPS = 8'b1101_1010;

  int phase;
  longint jump;
  bit loaded;
  longint planned_cycle;  // the edge that ends this cycle applies planned_jump
  longint planned_jump;
  bit landing;
  longint landing_time;
  longint last_step_cycle;  // first cycle whose time holds the last step

  initial begin
    phase = 0;
    jump = 0;
    loaded = 1'b0;
    planned_cycle = -1;
    planned_jump = 0;
    landing = 1'b0;
    landing_time = 0;
    last_step_cycle = -1;
    time_ns = '0;
  end

  // Add a step of any sign at the next edge, on top of the clock period
  function automatic void step_time(longint delta);
    jump += delta;
  endfunction

  // Add a step at the edge that ends cycle n, so that T(n + 1) holds it
  function automatic void step_at(longint n, longint delta);
    planned_cycle = n;
    planned_jump = delta;
  endfunction

  // Set the time to t at the next edge
  function automatic void step_to(longint t);
    landing = 1'b1;
    landing_time = t;
  endfunction

  always @(posedge clk) begin
    if (!loaded) begin
      time_ns <= start_time;
      loaded  <= 1'b1;
    end else if (landing) begin
      time_ns <= landing_time;
      landing = 1'b0;
      jump = 0;
      last_step_cycle = cycle + 1;
    end else begin
      if (cycle == planned_cycle) jump += planned_jump;
      if (jump != 0) last_step_cycle = cycle + 1;
      time_ns <= time_ns + (LONG_STEPS[phase] ? 64'd16 : 64'd15) + jump;
      jump = 0;
    end
    phase <= (phase + 1) % 8;
  end

endmodule
