-F jt_rtl.f
models/fakeram7_2048x39.v
models/fakeregfile_64x64.v
bind/jt_ing_checker.sv
bind/jt_swp_checker.sv
bind/jt_csr_checker.sv
bind/jt_mem_checker.sv
bind/jt_haz_checker.sv
bind/jt_acc_checker.sv
bind/jt_dec_checker.sv
bind/jt_cnt_checker.sv
bind/jt_formal_props_checker.sv
