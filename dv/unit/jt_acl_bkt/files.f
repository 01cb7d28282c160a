../../../rtl/acl/jt_acl_pkg.sv
../../../rtl/jt_ram_1rw.sv
../../../rtl/models/fakeram7_2048x39.v
../../../rtl/acl/jt_acl_match.sv
../../../rtl/acl/jt_acl_best.sv
../../../rtl/acl/jt_acl_bkt.sv
../../../rtl/acl/jt_acl_spl.sv
../../../rtl/acl/bind/jt_acl_write_checker.sv
../../../rtl/acl/bind/jt_acl_bkt_checker.sv
../../../rtl/acl/bind/jt_acl_spl_checker.sv
tb_jt_acl_bkt.sv
