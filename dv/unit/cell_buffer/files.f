+incdir+rtl
rtl/mlw_pkg.sv
rtl/mlw_rr_arbiter.sv
-f rtl/mlw_sram.f
-f rtl/mlw_cell_buffer.f
dv/checkers/mlw_ram_fifo_checker.sv
dv/checkers/mlw_cell_buffer_checker.sv
dv/checkers/mlw_cell_buffer_properties.sv
dv/unit/cell_buffer/mlw_cell_buffer_harness.sv
dv/unit/cell_buffer/mlw_cell_buffer_tb.sv
--top-module mlw_cell_buffer_tb
