rtl/mlw_ingress_port.sv
rtl/mlw_ingress.sv
