-f rtl/bhr_l2.f
bhr_formal_pkg.sv
bhr_formal_fifo_acct.sv
bhr_formal_tag_acct.sv
bhr_formal_pipe_acct.sv
bhr_formal_home_acct.sv
bhr_formal_write_acct.sv
bhr_formal_pers_acct.sv
bhr_formal_bind.sv
bhr_formal_mem_port.sv
bhr_formal_mem.sv
bhr_formal_xbar.sv
bhr_formal_top.sv
bhr_formal_props.sv
