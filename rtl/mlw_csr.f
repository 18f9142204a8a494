rtl/mlw_stat_counter.sv
rtl/mlw_apb_access.sv
rtl/mlw_csr_statistics.sv
rtl/mlw_csr.sv
