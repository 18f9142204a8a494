+incdir+rtl
-f rtl/mlw_tas.f
dv/checkers/mlw_tas_checker.sv
dv/checkers/mlw_apb_access_checker.sv
dv/unit/tas/mlw_tas_tb.sv
--top-module mlw_tas_tb
