rtl/mlw_admission.sv
