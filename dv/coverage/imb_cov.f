dv/coverage/imb_cov_sup.sv
dv/coverage/imb_cov_prot.sv
dv/coverage/imb_cov_sdm.sv
dv/coverage/imb_cov_regs.sv
dv/coverage/imb_cov_bank.sv
dv/coverage/imb_cov_rec.sv
dv/coverage/imb_cov_pwm.sv
dv/coverage/imb_cov_top.sv
dv/coverage/imb_cov_ctrl.sv
dv/coverage/imb_cov_bind.sv
-CFLAGS -DVL_USER_STOP
dv/coverage/imb_cov_stop.cpp
dv/coverage/imb_cov.vlt
