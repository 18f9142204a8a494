[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top mlw_queue_manager_formal mlw_pkg.sv mlw_fifo.sv mlw_sram_2p.sv mlw_queue_state.sv mlw_entry_pool.sv mlw_release_pipeline.sv mlw_queue_manager.sv mlw_queue_manager_formal.sv
prep -top mlw_queue_manager_formal
setundef -anyseq
select -set local c:g_queue*a_frames_match c:a_dequeue_not_empty c:a_pushout_not_empty c:a_pushout_not_protected c:a_entry_conservation
select -assert-count 12 @local
chformal -assert -remove t:$check @local %d

[files]
../rtl/mlw_pkg.sv
../rtl/mlw_fifo.sv
../rtl/mlw_sram_2p.sv
../rtl/mlw_queue_state.sv
../rtl/mlw_entry_pool.sv
../rtl/mlw_release_pipeline.sv
../rtl/mlw_queue_manager.sv
mlw_queue_manager_formal.sv
