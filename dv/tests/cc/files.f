+incdir+rtl/pkg
rtl/pkg/imb_pkg.sv
rtl/pkg/imb_reg_pkg.sv
rtl/pkg/imb_sched_pkg.sv
rtl/eng/imb_eng.sv
rtl/eng/imb_eng_check.sv
rtl/ctrl/imb_cc.sv
dv/tests/cc/tb_cc.sv
--top-module tb_cc
