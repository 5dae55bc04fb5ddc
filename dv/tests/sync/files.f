-Werror-USERFATAL
+incdir+rtl/pkg
rtl/pkg/imb_pkg.sv
rtl/pkg/imb_reg_pkg.sv
rtl/pkg/imb_sched_pkg.sv
rtl/eng/imb_eng.sv
rtl/eng/imb_eng_check.sv
rtl/eng/imb_cordic.sv
rtl/ctrl/imb_sync.sv
dv/tests/sync/tb_sync.sv
dv/tb/imb_tb_wall.cpp
--top-module tb_sync
