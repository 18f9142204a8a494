[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang --top mlw_max_tracker_formal -G NUM_QUEUES=8 mlw_pkg.sv mlw_max_tracker.sv mlw_max_tracker_formal.sv
prep -top mlw_max_tracker_formal

[files]
../rtl/mlw_pkg.sv
../rtl/mlw_max_tracker.sv
mlw_max_tracker_formal.sv
