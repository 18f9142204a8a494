[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang --top mlw_cell_buffer_formal -G NUM_CELLS=8 mlw_pkg.sv mlw_sram_1p.sv mlw_sram_2p.sv mlw_rr_arbiter.sv mlw_ram_fifo.sv mlw_free_list.sv mlw_bank_allocator.sv mlw_reclaim_walker.sv mlw_cell_buffer.sv mlw_cell_buffer_formal.sv
prep -top mlw_cell_buffer_formal
setundef -anyseq

[files]
../rtl/mlw_pkg.sv
../rtl/mlw_sram_1p.sv
../rtl/mlw_sram_2p.sv
../rtl/mlw_rr_arbiter.sv
../rtl/mlw_ram_fifo.sv
../rtl/mlw_free_list.sv
../rtl/mlw_bank_allocator.sv
../rtl/mlw_reclaim_walker.sv
../rtl/mlw_cell_buffer.sv
mlw_cell_buffer_formal.sv
