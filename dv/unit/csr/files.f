+incdir+rtl
rtl/mlw_pkg.sv
-f rtl/mlw_csr.f
dv/checkers/mlw_csr_checker.sv
dv/unit/csr/mlw_csr_if.sv
dv/unit/csr/mlw_csr_tb_pkg.sv
dv/unit/csr/mlw_csr_test_pkg.sv
dv/unit/csr/mlw_csr_bench.sv
dv/unit/csr/mlw_csr_saturation_bench.sv
dv/unit/csr/mlw_csr_tb.sv
dv/unit/csr/mlw_csr_header_dpi.c
--top-module mlw_csr_tb
