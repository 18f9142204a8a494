+incdir+rtl
rtl/mlw_reset_sync.sv
-f rtl/mlw_frer.f
dv/checkers/mlw_frer_checker.sv
dv/checkers/mlw_apb_access_checker.sv
dv/unit/frer/mlw_frer_tb.sv
--top-module mlw_frer_tb
