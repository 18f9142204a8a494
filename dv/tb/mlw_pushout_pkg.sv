package mlw_pushout_pkg;

  import mlw_ref_model_pkg::*;

  // The model runs its own pushouts on the block's arrivals. Its egress ports send when the
  // block's ports send, and a copy the model no longer holds is replaced by the head of the same
  // queue, so the model drains at the same rate as the block.
  class mlw_pushout_model extends mlw_ref_model;
    mlw_model_frame sending_copy[int];  // egress port to the copy the model sends
    int substitutions;
    int idle_sends;

    function new(int ports, int classes, int cells, mlw_victim_mode_e mode);
      super.new(ports, classes, cells, mode);
      follow_observed = 1'b0;
    endfunction

    function mlw_model_frame pick_copy(int port, longint key);
      mlw_model_frame f = frame_table.exists(key) ? frame_table[key] : null;
      int q;
      int longest = -1;
      if (f == null) return null;
      if (f.queued_mask[port]) return f;
      substitutions++;
      q = queue_of(port, f.class_id);
      if (queues[q].items.size() != 0) return queues[q].items[0];
      for (int c = 0; c < num_classes; c++) begin
        int other = queue_of(port, c);
        if (queues[other].items.size() != 0 && (longest < 0 || len[other] > len[longest]))
          longest = other;
      end
      if (longest < 0) return null;
      return queues[longest].items[0];
    endfunction

    function void send_first(mlw_model_event event_in);
      mlw_model_frame f = pick_copy(event_in.port, event_in.frame);
      sending_copy.delete(event_in.port);
      if (f == null) begin
        idle_sends++;
        return;
      end
      void'(unlink(f, event_in.port));
      f.copy_read[event_in.port] = 0;
      sending_copy[event_in.port] = f;
    endfunction

    function void send_cell(mlw_model_event event_in);
      mlw_model_frame f;
      if (!sending_copy.exists(event_in.port)) return;
      f = sending_copy[event_in.port];
      f.copy_read[event_in.port] = (event_in.cell_index + 1 < f.cells_written) ?
          event_in.cell_index + 1 : f.cells_written;
      release_cells(f);
    endfunction

    function void send_last(mlw_model_event event_in);
      mlw_model_frame f;
      if (!sending_copy.exists(event_in.port)) return;
      f = sending_copy[event_in.port];
      f.copy_read.delete(event_in.port);
      release_cells(f);
      sending_copy.delete(event_in.port);
    endfunction

    function void step(mlw_model_event event_in);
      advance(event_in.cycle);
      case (event_in.kind)
        EV_INGRESS_CELL: begin
          if (event_in.cell_index == 0) first_cell(event_in);
          else if (frame_table.exists(event_in.frame))
            later_cell(frame_table[event_in.frame], event_in);
        end
        EV_EGRESS_FIRST: send_first(event_in);
        EV_EGRESS_CELL: send_cell(event_in);
        EV_EGRESS_LAST: send_last(event_in);
        EV_CONFIG: apply_config(event_in.addr, event_in.data);
        EV_CHECK: check_register(event_in);
        EV_RESET: begin
          reset_config();
          reset_state();
        end
        default: ;
      endcase
      run_pushout();
    endfunction

    function void replay(mlw_model_event log[$]);
      clear_results();
      reset_config();
      reset_state();
      sending_copy.delete();
      substitutions = 0;
      idle_sends = 0;
      now = 0;
      foreach (log[i]) step(log[i]);
    endfunction

    function int lost_copies();
      return dropped_copies + pushouts;
    endfunction

    function real mean_victim_ratio();
      return (victim_ratio_count == 0) ? 0.0 : victim_ratio_sum / real'(victim_ratio_count);
    endfunction
  endclass

endpackage
