[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS imb_pkg.sv imb_reg_pkg.sv imb_pwm_carrier.sv imb_pwm_mod.sv imb_pwm_leg.sv imb_pwm_lock.sv imb_pwm.sv --top imb_pwm
prep -top imb_pwm

[files]
../../rtl/pkg/imb_pkg.sv
../../rtl/pkg/imb_reg_pkg.sv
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
../../rtl/pwm/imb_pwm_carrier.sv
../../rtl/pwm/imb_pwm_mod.sv
../../rtl/pwm/imb_pwm_leg.sv
../../rtl/pwm/imb_pwm_lock.sv
../../rtl/pwm/imb_pwm.sv
