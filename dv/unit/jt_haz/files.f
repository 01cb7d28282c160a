../../../rtl/jt_pkg.sv
../../../rtl/jt_haz.sv
../../../rtl/bind/jt_haz_checker.sv
tb_jt_haz.sv
