+incdir+rtl
rtl/mlw_pkg.sv
rtl/mlw_fifo.sv
-f rtl/mlw_admission.f
dv/checkers/mlw_admission_checker.sv
dv/checkers/mlw_max_tracker_properties.sv
dv/checkers/mlw_max_tree_properties.sv
dv/unit/admission/mlw_admission_model.sv
dv/unit/admission/mlw_admission_env.sv
dv/unit/admission/tb_admission.sv
--top-module tb_admission
