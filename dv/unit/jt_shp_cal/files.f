../../../rtl/shaper/jt_shp_pkg.sv
../../../rtl/shaper/jt_shp_ram_fast.sv
../../../rtl/shaper/jt_shp_cal_walker.sv
../../../rtl/shaper/jt_shp_cal.sv
../../../rtl/models/fakeregfile_64x64.v
../../../rtl/shaper/bind/jt_shp_cal_checker.sv
jt_shp_cal_bench.sv
tb_jt_shp_cal.sv
