[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --top jt_shp_m62_miter jt_shp_pkg.sv jt_shp_sel_rr.sv jt_shp_sel.sv jt_shp_sel_mutant.sv jt_shp_m62_miter.sv
prep -top jt_shp_m62_miter
cover: chformal -assert -remove

[files]
$MUTANT_DIR/gold/shaper/jt_shp_pkg.sv
$MUTANT_DIR/gold/shaper/jt_shp_sel_rr.sv
$MUTANT_DIR/gold/shaper/jt_shp_sel.sv
$MUTANT_DIR/mutant/jt_shp_sel_mutant.sv
jt_shp_m62_miter.sv
