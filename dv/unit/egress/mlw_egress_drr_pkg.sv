package mlw_egress_drr_pkg;

  // Deficit round robin over the lower classes of one port, written from the specification
  class mlw_egress_drr_model;
    int unsigned classes;
    longint quantum[];
    longint deficit[];
    int unsigned turn;

    // CHOICE IN FLIGHT
    bit pending;
    int unsigned pending_class;
    longint pending_budget;

    // TALLIES
    longint rule_bytes[];  // bytes of the frames the rule chose
    longint sent_bytes[];  // bytes of the frames the design sent
    int unsigned visits[];  // quanta granted
    int unsigned exact_fits;  // turn kept on a head of exactly the deficit
    int unsigned refills;  // backlog again after emptying with a deficit left
    bit emptied_with_deficit[];

    function new(int unsigned class_count);
      classes = class_count;
      quantum = new[classes];
      deficit = new[classes];
      rule_bytes = new[classes];
      sent_bytes = new[classes];
      visits = new[classes];
      emptied_with_deficit = new[classes];
      reset();
    endfunction

    function void reset();
      turn = 0;
      pending = 1'b0;
      foreach (deficit[c]) begin
        deficit[c] = 0;
        emptied_with_deficit[c] = 1'b0;
      end
    endfunction

    // Class the rule serves next, or -1 when no lower class has a frame
    function int pick(bit backlogged[], longint head_bytes[], output longint budget,
                      output bit fresh);
      budget = 0;
      fresh  = 1'b0;
      if (backlogged[turn] && head_bytes[turn] <= deficit[turn]) begin
        budget = deficit[turn];
        return int'(turn);
      end
      fresh = 1'b1;
      for (int unsigned step = 1; step <= classes; step++) begin
        int unsigned c;
        c = (turn + step) % classes;
        if (backlogged[c]) begin
          budget = deficit[c] + quantum[c];
          return int'(c);
        end
      end
      return -1;
    endfunction

    // Returns the class the rule serves, and follows it when the design chose the same
    function int choose(bit backlogged[], longint head_bytes[], int unsigned chosen);
      longint budget;
      bit fresh;
      int expected;
      expected = pick(backlogged, head_bytes, budget, fresh);
      if (expected >= 0 && !fresh && head_bytes[turn] == deficit[turn]) begin
        exact_fits++;
      end
      if (expected >= 0 && fresh) begin
        visits[expected]++;
      end
      if (expected >= 0) begin
        rule_bytes[expected] += head_bytes[expected];
      end
      pending = (expected >= 0) && (int'(chosen) == expected);
      pending_class = chosen;
      pending_budget = budget;
      return expected;
    endfunction

    function void sent(int unsigned sent_class, longint bytes);
      sent_bytes[sent_class] += bytes;
      if (pending && pending_class == sent_class) begin
        deficit[pending_class] = (pending_budget >= bytes) ? pending_budget - bytes : 0;
        turn = pending_class;
      end
      pending = 1'b0;
    endfunction

    function void cancelled();
      pending = 1'b0;
    endfunction

    // Once a cycle, after any commit of that cycle
    function void settle(bit backlogged[]);
      foreach (deficit[c]) begin
        if (!backlogged[c]) begin
          if (deficit[c] != 0) begin
            emptied_with_deficit[c] = 1'b1;
          end
          deficit[c] = 0;
        end else if (emptied_with_deficit[c]) begin
          emptied_with_deficit[c] = 1'b0;
          refills++;
        end
      end
    endfunction

  endclass

endpackage
