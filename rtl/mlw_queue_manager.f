rtl/mlw_queue_manager.sv
