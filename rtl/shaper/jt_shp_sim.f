-F jt_shp_rtl.f
../models/fakeregfile_64x64.v
bind/jt_shp_hin_checker.sv
bind/jt_shp_sel_checker.sv
bind/jt_shp_mem_checker.sv
bind/jt_shp_upd_checker.sv
bind/jt_shp_cal_checker.sv
bind/jt_shp_csr_checker.sv
bind/jt_shp_top_checker.sv
