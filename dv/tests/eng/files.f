+incdir+rtl/pkg
rtl/pkg/imb_pkg.sv
rtl/pkg/imb_reg_pkg.sv
rtl/pkg/imb_sched_pkg.sv
rtl/eng/imb_eng.sv
dv/tests/eng/tb_eng.sv
--top-module tb_eng
