+incdir+rtl
rtl/mlw_pkg.sv
rtl/mlw_fifo.sv
rtl/mlw_rr_arbiter.sv
-f rtl/mlw_ingress.f
dv/checkers/mlw_ingress_port_checker.sv
dv/checkers/mlw_ingress_checker.sv
dv/unit/ingress/mlw_ingress_tb.sv
--top-module mlw_ingress_tb
