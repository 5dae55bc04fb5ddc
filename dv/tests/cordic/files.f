+incdir+rtl/pkg
rtl/pkg/imb_pkg.sv
rtl/pkg/imb_reg_pkg.sv
rtl/pkg/imb_sched_pkg.sv
rtl/eng/imb_cordic.sv
dv/tests/cordic/tb_cordic.sv
--top-module tb_cordic
