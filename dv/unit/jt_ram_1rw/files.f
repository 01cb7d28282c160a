../../../rtl/jt_ram_1rw.sv
../../../rtl/models/fakeram7_2048x39.v
tb_jt_ram_1rw.sv
