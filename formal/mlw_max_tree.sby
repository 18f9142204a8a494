[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top mlw_max_tree_formal -G NUM_QUEUES=64 mlw_pkg.sv mlw_max_select.sv mlw_max_tree.sv mlw_max_tree_formal.sv
prep -top mlw_max_tree_formal

[files]
../rtl/mlw_pkg.sv
../rtl/mlw_max_select.sv
../rtl/mlw_max_tree.sv
mlw_max_tree_formal.sv
