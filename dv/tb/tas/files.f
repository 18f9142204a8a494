--timescale 1ns/1ps
-f rtl/mlw_tas.f
dv/checkers/mlw_tas_checker.sv
dv/checkers/mlw_apb_access_checker.sv
dv/model/mlw_ref_model_pkg.sv
dv/model/mlw_tas_model_pkg.sv
dv/tb/mlw_tb_pkg.sv
dv/tb/mlw_axis_checker.sv
dv/tb/mlw_apb_master.sv
dv/tb/mlw_apb_checker.sv
dv/tb/mlw_tas_time_source.sv
dv/tb/mlw_tas_mac_merge.sv
dv/tb/mlw_tb_tas.sv
--top-module mlw_tb_tas
