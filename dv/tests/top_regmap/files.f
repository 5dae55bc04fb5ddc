--timescale 1ns/1ps
-f rtl/imb_top.f
-f rtl/sim_models.f
dv/tb/imb_tb_pkg.sv
dv/tb/imb_tb_wall.cpp
dv/tb/imb_tb_apb_host.sv
dv/tb/imb_tb_sdm_model.sv
dv/tb/imb_tb_sdm_bank.sv
dv/tests/top_regmap/tb_top_regmap.sv
--top-module tb_top_regmap
