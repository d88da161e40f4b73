-f rtl/bhr_l2.f
dv/smoke/bhr_smoke_tb.sv
