+incdir+rtl/pkg
rtl/pkg/imb_pkg.sv
rtl/pkg/imb_reg_pkg.sv
rtl/pkg/imb_sched_pkg.sv
rtl/eng/imb_eng.sv
rtl/eng/imb_eng_check.sv
rtl/eng/imb_cordic.sv
rtl/ctrl/imb_mod.sv
rtl/ctrl/imb_mod_limit.sv
dv/tests/mod/tb_mod.sv
--top-module tb_mod
