+incdir+rtl
rtl/bhr_pkg.sv
rtl/bhr_ram_1r1w.sv
rtl/bhr_predictor.sv
dv/mshr/bhr_predictor_tb.sv
