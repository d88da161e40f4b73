+incdir+rtl
rtl/bhr_pkg.sv
rtl/bhr_frontend.sv
rtl/bhr_home_agent.sv
rtl/bhr_l2_slice.sv
rtl/bhr_mshr_file.sv
rtl/bhr_pipe.sv
rtl/bhr_predictor.sv
rtl/bhr_ptable.sv
rtl/bhr_ram_1r1w.sv
rtl/bhr_ram_1rw.sv
rtl/bhr_regs.sv
rtl/bhr_ring_stop.sv
rtl/bhr_snoop.sv
rtl/bhr_wcb.sv
