rtl/mlw_replicator.sv
