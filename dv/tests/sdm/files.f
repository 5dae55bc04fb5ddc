+incdir+rtl/pkg
rtl/pkg/imb_pkg.sv
rtl/pkg/imb_reg_pkg.sv
rtl/common/imb_cdc_sync.sv
rtl/sdm/imb_sdm_capture.sv
rtl/sdm/imb_sdm_dec.sv
rtl/sdm/imb_sdm_ofs.sv
rtl/sdm/imb_sdm.sv
dv/tests/sdm/tb_sdm_modulator.sv
dv/tests/sdm/tb_sdm.sv
--timescale 1ns/1ps
--top-module tb_sdm
