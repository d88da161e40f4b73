-f rtl/bhr_l2.f
+incdir+dv/sys
dv/sys/bhr_tb_pkg.sv
dv/sys/bhr_tb_hbm.sv
dv/sys/bhr_tb_sys.sv
dv/model/bhr_model.c
