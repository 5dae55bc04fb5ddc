[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS imb_pkg.sv imb_reg_pkg.sv imb_sched_pkg.sv imb_seq.sv seq_check.sv imb_seq_fv.sv --top imb_seq_fv
prep -top imb_seq_fv

[files]
../../rtl/pkg/imb_pkg.sv
../../rtl/pkg/imb_reg_pkg.sv
../../rtl/pkg/imb_sched_pkg.sv
../../rtl/pkg/imb_reg_glb.svh
../../rtl/pkg/imb_reg_seq.svh
../../rtl/pkg/imb_reg_sdm.svh
../../rtl/pkg/imb_reg_pwm.svh
../../rtl/pkg/imb_reg_sync.svh
../../rtl/pkg/imb_reg_cc.svh
../../rtl/pkg/imb_reg_mod.svh
../../rtl/pkg/imb_reg_prot.svh
../../rtl/pkg/imb_reg_outer.svh
../../rtl/pkg/imb_reg_rec.svh
../../rtl/pkg/imb_sched_sync.svh
../../rtl/pkg/imb_sched_cc.svh
../../rtl/pkg/imb_sched_mod.svh
../../rtl/pkg/imb_sched_outer.svh
../../rtl/seq/imb_seq.sv
../../dv/tests/seq/seq_check.sv
../../formal/seq/imb_seq_fv.sv
