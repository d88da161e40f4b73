+incdir+rtl
rtl/bhr_pkg.sv
rtl/bhr_ram_1r1w.sv
rtl/bhr_wcb.sv
dv/fe/bhr_wcb_tb.sv
