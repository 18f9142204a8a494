rtl/mlw_max_select.sv
rtl/mlw_max_tree.sv
rtl/mlw_max_tracker.sv
rtl/mlw_pushout_engine.sv
rtl/mlw_admission_reserve_write.sv
rtl/mlw_admission_entries.sv
rtl/mlw_admission_queues.sv
rtl/mlw_admission_victim.sv
rtl/mlw_admission_held.sv
rtl/mlw_admission_slot.sv
rtl/mlw_admission.sv
