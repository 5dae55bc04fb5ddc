+incdir+rtl/pkg
rtl/pkg/imb_pkg.sv
rtl/pkg/imb_reg_pkg.sv
rtl/common/imb_cdc_sync.sv
rtl/pwm/imb_pwm_carrier.sv
rtl/pwm/imb_pwm_mod.sv
rtl/pwm/imb_pwm_leg.sv
rtl/pwm/imb_pwm_lock.sv
rtl/pwm/imb_pwm.sv
dv/tests/pwm/pwm_ref.sv
dv/tests/pwm/pwm_gate_monitor.sv
dv/tests/pwm/tb_pwm.sv
dv/tb/imb_tb_wall.cpp
--top-module tb_pwm
