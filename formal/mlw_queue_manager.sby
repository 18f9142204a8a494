[options]
mode bmc
depth 7

[engines]
abc bmc3

[script]
read_slang --top mlw_queue_manager_formal mlw_pkg.sv mlw_fifo.sv mlw_sram_2p.sv mlw_queue_state.sv mlw_entry_pool.sv mlw_release_pipeline.sv mlw_queue_manager.sv mlw_queue_manager_formal.sv
prep -top mlw_queue_manager_formal
setundef -anyseq

[files]
../rtl/mlw_pkg.sv
../rtl/mlw_fifo.sv
../rtl/mlw_sram_2p.sv
../rtl/mlw_queue_state.sv
../rtl/mlw_entry_pool.sv
../rtl/mlw_release_pipeline.sv
../rtl/mlw_queue_manager.sv
mlw_queue_manager_formal.sv
