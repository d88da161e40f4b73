+incdir+rtl
rtl/bhr_pkg.sv
rtl/bhr_regs.sv
dv/fe/bhr_regs_tb.sv
