rtl/mlw_cell_buffer.sv
