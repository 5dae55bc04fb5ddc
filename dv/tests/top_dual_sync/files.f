-f dv/tb/imb_tb_dual.f
