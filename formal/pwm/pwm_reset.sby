[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL_RESET_RUN -D SYNTHESIS imb_pkg.sv imb_pwm_lock.sv --top imb_pwm_lock
prep -top imb_pwm_lock

[files]
../../rtl/pkg/imb_pkg.sv
../../rtl/pwm/imb_pwm_lock.sv
