+incdir+rtl
rtl/bhr_pkg.sv
rtl/bhr_ram_1r1w.sv
rtl/bhr_snoop.sv
dv/mshr/bhr_snoop_tb.sv
