[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang --top jt_shp_sel_formal -G OWNERSHIP=1 -G HEADS=0 -G ROUND_ROBIN=0 jt_shp_pkg.sv jt_shp_hin.sv jt_shp_sel_rr.sv jt_shp_sel.sv jt_shp_sel_formal.sv
prep -top jt_shp_sel_formal
cover: chformal -assert -remove

[files]
../../rtl/shaper/jt_shp_pkg.sv
../../rtl/shaper/jt_shp_hin.sv
../../rtl/shaper/jt_shp_sel_rr.sv
../../rtl/shaper/jt_shp_sel.sv
jt_shp_sel_formal.sv
