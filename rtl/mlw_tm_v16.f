+incdir+${MLW_ROOT}/rtl
${MLW_ROOT}/rtl/mlw_pkg.sv
${MLW_ROOT}/rtl/mlw_sram_1p.sv
${MLW_ROOT}/rtl/mlw_sram_2p.sv
${MLW_ROOT}/rtl/mlw_reset_sync.sv
${MLW_ROOT}/rtl/mlw_ingress_port.sv
${MLW_ROOT}/rtl/mlw_ingress.sv
${MLW_ROOT}/rtl/mlw_cell_buffer.sv
${MLW_ROOT}/rtl/mlw_queue_manager.sv
${MLW_ROOT}/rtl/mlw_replicator.sv
${MLW_ROOT}/rtl/mlw_admission.sv
${MLW_ROOT}/rtl/mlw_egress_port.sv
${MLW_ROOT}/rtl/mlw_egress.sv
${MLW_ROOT}/rtl/mlw_csr.sv
${MLW_ROOT}/rtl/mlw_tm.sv
${MLW_ROOT}/rtl/mlw_tm_v16.sv
