[options]
mode bmc
depth 16
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D BHR_CFG_FORMAL -D BHR_NO_ASSERT -D BHR_CHECK_WRITER -f formal.f --top bhr_formal_top
hierarchy -top bhr_formal_top
proc
memory_collect
cutpoint t:$mem_v2 r:WIDTH>=256 %i n:*u_data.* n:*.g_half* n:*_beat* %u %u %i
opt_clean
select -set keep t:$check %ci*
delete @keep %n
opt_clean
prep -top bhr_formal_top

[files]
rtl
dv/formal/formal.f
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
dv/formal/bhr_formal_props.sv
