+incdir+rtl
rtl/bhr_pkg.sv
rtl/bhr_ram_1r1w.sv
rtl/bhr_fe_release.sv
rtl/bhr_fe_park.sv
rtl/bhr_frontend.sv
dv/fe/bhr_fe_tb.sv
