../../../rtl/jt_ram_1r1w.sv
../../../rtl/models/fakeregfile_64x64.v
tb_jt_ram_1r1w.sv
