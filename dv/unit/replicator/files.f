+incdir+rtl
rtl/mlw_pkg.sv
rtl/mlw_fifo.sv
-f rtl/mlw_replicator.f
dv/checkers/mlw_replicator_checker.sv
dv/unit/replicator/mlw_replicator_tb.sv
--top-module mlw_replicator_tb
