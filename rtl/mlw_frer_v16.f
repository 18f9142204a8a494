+incdir+rtl
rtl/mlw_reset_sync.sv
-f rtl/mlw_frer.f
rtl/mlw_frer_v16.sv
