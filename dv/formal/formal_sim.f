+define+BHR_CFG_FORMAL
-f rtl/bhr_l2.f
dv/formal/bhr_formal_pkg.sv
dv/formal/bhr_formal_acct.sv
dv/formal/bhr_formal_bind.sv
dv/formal/bhr_formal_mem.sv
dv/formal/bhr_formal_xbar.sv
dv/formal/bhr_formal_top.sv
dv/formal/bhr_formal_sva.sv
dv/formal/bhr_formal_tb.sv
