../../../rtl/jt_pkg.sv
../../../rtl/jt_acc.sv
../../../rtl/jt_dec.sv
../../../rtl/bind/jt_acc_checker.sv
../../../rtl/bind/jt_dec_checker.sv
jt_dec_model_pkg.sv
tb_jt_dec.sv
