+incdir+rtl/pkg
rtl/pkg/imb_pkg.sv
rtl/pkg/imb_reg_pkg.sv
rtl/common/imb_cdc_sync.sv
rtl/pwm/imb_pwm_carrier.sv
rtl/pwm/imb_pwm_mod.sv
rtl/pwm/imb_pwm_leg.sv
rtl/pwm/imb_pwm_lock.sv
rtl/pwm/imb_pwm.sv
rtl/prot/imb_prot_sinc2.sv
rtl/prot/imb_prot_cmp.sv
rtl/prot/imb_prot_pin.sv
rtl/prot/imb_prot.sv
dv/tb/imb_tb_pkg.sv
dv/tb/imb_tb_sdm_model.sv
dv/tests/prot/prot_ref.sv
dv/tests/prot/tb_prot.sv
dv/tb/imb_tb_wall.cpp
--timescale 1ns/1ps
--top-module tb_prot
