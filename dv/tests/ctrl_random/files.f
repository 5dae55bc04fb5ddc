--timescale 1ns/1ps
+incdir+rtl/pkg
rtl/pkg/imb_pkg.sv
rtl/pkg/imb_reg_pkg.sv
rtl/pkg/imb_sched_pkg.sv
rtl/eng/imb_eng.sv
rtl/eng/imb_eng_check.sv
rtl/eng/imb_cordic.sv
rtl/ctrl/imb_sync.sv
rtl/ctrl/imb_cc.sv
rtl/ctrl/imb_mod.sv
rtl/ctrl/imb_mod_limit.sv
rtl/ctrl/imb_outer_divsqrt.sv
rtl/ctrl/imb_outer_sup.sv
rtl/ctrl/imb_outer.sv
rtl/ctrl/imb_ctrl.sv
rtl/seq/imb_seq.sv
dv/tb/imb_tb_pkg.sv
dv/tb/imb_tb_wall.cpp
dv/tb/imb_tb_tick_log.sv
dv/tests/ctrl_random/tb_ctrl_random.sv
--top-module tb_ctrl_random
