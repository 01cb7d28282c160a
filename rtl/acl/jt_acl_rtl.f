jt_acl_pkg.sv
../jt_ram_1rw.sv
jt_acl_match.sv
jt_acl_best.sv
jt_acl_ing.sv
jt_acl_lvl.sv
jt_acl_spl.sv
jt_acl_bkt.sv
jt_acl_res.sv
jt_acl_csr.sv
jt_acl_top.sv
