[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS imb_pkg.sv imb_pwm_mod.sv --top imb_pwm_mod
prep -top imb_pwm_mod

[files]
../../rtl/pkg/imb_pkg.sv
../../rtl/pwm/imb_pwm_mod.sv
