[tasks]
prove
cover
control

[options]
timeout 600
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 80
control: mode bmc
control: depth 4
control: expect fail

[engines]
smtbmc yices

[script]
prove: read_slang -f sources.f
cover: read_slang -f sources.f
control: read_slang -f sources.f -G GUARANTEE=0
prep -top jt_shp_m47_miter
cover: chformal -assert -remove

[file sources.f]
--top jt_shp_m47_miter
jt_shp_pkg.sv
jt_ram_1r1w.sv
fakeregfile_64x64.v
jt_shp_sel_rr.sv
jt_shp_sel.sv
jt_shp_mem.sv
jt_shp_csr.sv
jt_shp_sel_mutant.sv
jt_shp_m47_miter.sv

[files]
$MUTANT_DIR/gold/shaper/jt_shp_pkg.sv
$MUTANT_DIR/gold/jt_ram_1r1w.sv
$MUTANT_DIR/gold/models/fakeregfile_64x64.v
$MUTANT_DIR/gold/shaper/jt_shp_sel_rr.sv
$MUTANT_DIR/gold/shaper/jt_shp_sel.sv
$MUTANT_DIR/gold/shaper/jt_shp_mem.sv
$MUTANT_DIR/gold/shaper/jt_shp_csr.sv
$MUTANT_DIR/mutant/jt_shp_sel_mutant.sv
jt_shp_m47_miter.sv
