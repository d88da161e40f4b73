+define+BHR_CFG_FORMAL
-f rtl/bhr_l2.f
dv/formal/bhr_formal_pkg.sv
dv/formal/bhr_formal_fifo_acct.sv
dv/formal/bhr_formal_tag_acct.sv
dv/formal/bhr_formal_pipe_acct.sv
dv/formal/bhr_formal_home_acct.sv
dv/formal/bhr_formal_write_acct.sv
dv/formal/bhr_formal_pers_acct.sv
dv/formal/bhr_formal_bind.sv
dv/formal/bhr_formal_mem_port.sv
dv/formal/bhr_formal_mem.sv
dv/formal/bhr_formal_xbar.sv
dv/formal/bhr_formal_top.sv
dv/formal/bhr_formal_sva.sv
dv/formal/bhr_formal_tb.sv
