+incdir+rtl
rtl/mlw_pkg.sv
rtl/mlw_rr_arbiter.sv
-f rtl/mlw_egress.f
dv/checkers/mlw_egress_checker.sv
dv/checkers/mlw_egress_stream_checker.sv
dv/unit/egress/mlw_egress_tb_pkg.sv
dv/unit/egress/mlw_egress_drr_pkg.sv
dv/unit/egress/mlw_egress_queue_model.sv
dv/unit/egress/mlw_egress_buffer_model.sv
dv/unit/egress/mlw_egress_order_model.sv
dv/unit/egress/mlw_egress_env.sv
dv/unit/egress/mlw_egress_tb.sv
--top-module mlw_egress_tb
