jt_pkg.sv
jt_ram_1rw.sv
jt_ram_1r1w.sv
jt_ing.sv
jt_swp.sv
jt_csr.sv
jt_mem.sv
jt_haz.sv
jt_acc.sv
jt_dec.sv
jt_cnt.sv
jt_top.sv
