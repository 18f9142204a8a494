`verilator_config

// cell_bank returns one field of the cell id, so the other bits are unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mlw_pkg.sv" -match "Bits of function variable are not used: 'id'*"
