rtl/mlw_tas_pkg.sv
rtl/mlw_reset_sync.sv
rtl/mlw_stat_counter.sv
rtl/mlw_apb_access.sv
rtl/mlw_tas_remainder.sv
rtl/mlw_tas_lists.sv
rtl/mlw_tas_schedule.sv
rtl/mlw_tas_transmit.sv
rtl/mlw_tas_csr.sv
rtl/mlw_tas.sv
