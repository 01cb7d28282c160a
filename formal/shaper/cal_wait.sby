[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang --top jt_shp_cal_formal -G PART=2 jt_shp_pkg.sv jt_shp_ram_fast.sv jt_shp_cal_walker.sv jt_shp_cal.sv jt_shp_cal_formal.sv
prep -top jt_shp_cal_formal
cover: chformal -assert -remove

[files]
../../rtl/shaper/jt_shp_pkg.sv
../../rtl/shaper/jt_shp_ram_fast.sv
../../rtl/shaper/jt_shp_cal_walker.sv
../../rtl/shaper/jt_shp_cal.sv
jt_shp_cal_formal.sv
