+incdir+rtl
rtl/mlw_pkg.sv
rtl/mlw_fifo.sv
-f rtl/mlw_sram.f
-f rtl/mlw_queue_manager.f
dv/checkers/mlw_queue_manager_checker.sv
dv/checkers/mlw_queue_manager_properties.sv
dv/unit/queue_manager/mlw_queue_manager_bench.sv
dv/unit/queue_manager/mlw_queue_manager_tb.sv
--top-module mlw_queue_manager_tb
