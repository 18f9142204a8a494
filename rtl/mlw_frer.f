rtl/mlw_frer_pkg.sv
rtl/mlw_sram_2p.sv
rtl/mlw_stat_counter.sv
rtl/mlw_apb_access.sv
rtl/mlw_frer_packer.sv
rtl/mlw_frer_port.sv
rtl/mlw_frer_decision.sv
rtl/mlw_frer_regs.sv
rtl/mlw_frer.sv
