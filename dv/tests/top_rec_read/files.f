-f dv/tb/imb_tb_top.f
