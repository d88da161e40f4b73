-f rtl/bhr_l2.f
bhr_formal_pkg.sv
bhr_formal_acct.sv
bhr_formal_bind.sv
bhr_formal_mem.sv
bhr_formal_xbar.sv
bhr_formal_top.sv
bhr_formal_props.sv
