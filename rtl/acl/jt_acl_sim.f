-F jt_acl_rtl.f
../models/fakeram7_2048x39.v
bind/jt_acl_write_checker.sv
bind/jt_acl_ing_checker.sv
bind/jt_acl_lvl_checker.sv
bind/jt_acl_spl_checker.sv
bind/jt_acl_bkt_checker.sv
bind/jt_acl_res_checker.sv
bind/jt_acl_csr_checker.sv
bind/jt_acl_top_checker.sv
