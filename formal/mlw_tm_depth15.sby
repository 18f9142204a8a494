[options]
mode bmc
depth 15

[engines]
abc bmc3

[script]
read_slang --top mlw_tm_formal -G NUM_PORTS=4 -G NUM_CLASSES=2 -G NUM_CELLS=32 mlw_pkg.sv mlw_fifo.sv mlw_rr_arbiter.sv mlw_reset_sync.sv mlw_sram_1p.sv mlw_sram_2p.sv mlw_ingress_port.sv mlw_ingress.sv mlw_ram_fifo.sv mlw_free_list.sv mlw_bank_allocator.sv mlw_reclaim_walker.sv mlw_cell_buffer.sv mlw_queue_state.sv mlw_entry_pool.sv mlw_release_pipeline.sv mlw_queue_manager.sv mlw_replicator.sv mlw_max_select.sv mlw_max_tree.sv mlw_max_tracker.sv mlw_pushout_engine.sv mlw_admission_reserve_write.sv mlw_admission_entries.sv mlw_admission_queues.sv mlw_admission_victim.sv mlw_admission_held.sv mlw_admission_slot.sv mlw_admission.sv mlw_drr_scheduler.sv mlw_egress_serializer.sv mlw_egress_port.sv mlw_egress.sv mlw_stat_counter.sv mlw_csr_statistics.sv mlw_apb_access.sv mlw_csr.sv mlw_tm.sv mlw_tm_formal.sv
prep -top mlw_tm_formal
setundef -anyseq

[files]
../rtl/mlw_pkg.sv
../rtl/mlw_fifo.sv
../rtl/mlw_rr_arbiter.sv
../rtl/mlw_reset_sync.sv
../rtl/mlw_sram_1p.sv
../rtl/mlw_sram_2p.sv
../rtl/mlw_ingress_port.sv
../rtl/mlw_ingress.sv
../rtl/mlw_ram_fifo.sv
../rtl/mlw_free_list.sv
../rtl/mlw_bank_allocator.sv
../rtl/mlw_reclaim_walker.sv
../rtl/mlw_cell_buffer.sv
../rtl/mlw_queue_state.sv
../rtl/mlw_entry_pool.sv
../rtl/mlw_release_pipeline.sv
../rtl/mlw_queue_manager.sv
../rtl/mlw_replicator.sv
../rtl/mlw_max_select.sv
../rtl/mlw_max_tree.sv
../rtl/mlw_max_tracker.sv
../rtl/mlw_pushout_engine.sv
../rtl/mlw_admission_reserve_write.sv
../rtl/mlw_admission_entries.sv
../rtl/mlw_admission_queues.sv
../rtl/mlw_admission_victim.sv
../rtl/mlw_admission_held.sv
../rtl/mlw_admission_slot.sv
../rtl/mlw_admission.sv
../rtl/mlw_drr_scheduler.sv
../rtl/mlw_egress_serializer.sv
../rtl/mlw_egress_port.sv
../rtl/mlw_egress.sv
../rtl/mlw_stat_counter.sv
../rtl/mlw_csr_statistics.sv
../rtl/mlw_apb_access.sv
../rtl/mlw_csr.sv
../rtl/mlw_tm.sv
mlw_tm_formal.sv
