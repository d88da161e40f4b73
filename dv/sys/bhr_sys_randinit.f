-f dv/sys/bhr_sys.f
--two-state=random:7
--two-state-module=bhr_l2_slice
