dv/checkers/mlw_admission_checker.sv
dv/checkers/mlw_cell_buffer_checker.sv
dv/checkers/mlw_cell_buffer_properties.sv
dv/checkers/mlw_apb_access_checker.sv
dv/checkers/mlw_csr_checker.sv
dv/checkers/mlw_egress_checker.sv
dv/checkers/mlw_ingress_checker.sv
dv/checkers/mlw_ingress_port_checker.sv
dv/checkers/mlw_max_tracker_properties.sv
dv/checkers/mlw_max_tree_properties.sv
dv/checkers/mlw_queue_manager_checker.sv
dv/checkers/mlw_queue_manager_properties.sv
dv/checkers/mlw_ram_fifo_checker.sv
dv/checkers/mlw_replicator_checker.sv
dv/checkers/mlw_tm_checker.sv
dv/checkers/mlw_tm_ownership_checker.sv
dv/checkers/mlw_tm_cover.sv
