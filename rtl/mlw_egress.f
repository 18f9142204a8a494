rtl/mlw_drr_scheduler.sv
rtl/mlw_egress_serializer.sv
rtl/mlw_egress_port.sv
rtl/mlw_egress.sv
