+incdir+rtl
rtl/bhr_pkg.sv
rtl/bhr_ptable.sv
dv/mshr/bhr_ptable_tb.sv
