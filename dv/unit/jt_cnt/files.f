../../../rtl/jt_pkg.sv
../../../rtl/jt_cnt.sv
../../../rtl/bind/jt_cnt_checker.sv
tb_jt_cnt.sv
