../../../rtl/shaper/jt_shp_ram_fast.sv
../../../rtl/models/fakeregfile_64x64.v
tb_jt_shp_ram_fast.sv
