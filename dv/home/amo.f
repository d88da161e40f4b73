+incdir+rtl
rtl/bhr_pkg.sv
rtl/bhr_amo_alu.sv
dv/home/bhr_amo_alu_tb.sv
