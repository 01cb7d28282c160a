[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang --top jt_shp_upd_formal jt_shp_pkg.sv jt_shp_upd_cost.sv jt_shp_upd.sv jt_shp_upd_formal.sv
prep -flatten -top jt_shp_upd_formal
cover: chformal -assert -remove

[files]
../../rtl/shaper/jt_shp_pkg.sv
../../rtl/shaper/jt_shp_upd_cost.sv
../../rtl/shaper/jt_shp_upd.sv
jt_shp_upd_formal.sv
