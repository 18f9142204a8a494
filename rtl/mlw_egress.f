rtl/mlw_egress_port.sv
rtl/mlw_egress.sv
