jt_shp_pkg.sv
../jt_ram_1r1w.sv
jt_shp_ram_fast.sv
jt_shp_hin.sv
jt_shp_sel_rr.sv
jt_shp_sel.sv
jt_shp_mem.sv
jt_shp_upd_cost.sv
jt_shp_upd.sv
jt_shp_cal_walker.sv
jt_shp_cal.sv
jt_shp_csr.sv
jt_shp_top.sv
