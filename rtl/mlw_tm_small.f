+incdir+rtl
rtl/mlw_pkg.sv
rtl/mlw_fifo.sv
rtl/mlw_rr_arbiter.sv
rtl/mlw_reset_sync.sv
-f rtl/mlw_sram.f
-f rtl/mlw_ingress.f
-f rtl/mlw_cell_buffer.f
-f rtl/mlw_queue_manager.f
-f rtl/mlw_replicator.f
-f rtl/mlw_admission.f
-f rtl/mlw_egress.f
-f rtl/mlw_csr.f
rtl/mlw_tm.sv
