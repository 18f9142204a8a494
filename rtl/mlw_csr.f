rtl/mlw_csr.sv
