rtl/mlw_sram_1p.sv
rtl/mlw_sram_2p.sv
