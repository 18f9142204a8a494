rtl/mlw_ram_fifo.sv
rtl/mlw_free_list.sv
rtl/mlw_bank_allocator.sv
rtl/mlw_reclaim_walker.sv
rtl/mlw_cell_buffer.sv
