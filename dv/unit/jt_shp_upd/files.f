../../../rtl/shaper/jt_shp_pkg.sv
../../../rtl/shaper/jt_shp_upd_cost.sv
../../../rtl/shaper/jt_shp_upd.sv
../../../rtl/shaper/bind/jt_shp_upd_checker.sv
tb_jt_shp_upd.sv
