rtl/mlw_queue_state.sv
rtl/mlw_entry_pool.sv
rtl/mlw_release_pipeline.sv
rtl/mlw_queue_manager.sv
