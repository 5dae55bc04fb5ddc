+incdir+rtl/pkg
rtl/pkg/imb_pkg.sv
rtl/pkg/imb_reg_pkg.sv
rtl/pkg/imb_sched_pkg.sv
rtl/seq/imb_seq.sv
dv/tests/seq/seq_check.sv
dv/tests/seq/tb_seq.sv
--top-module tb_seq
