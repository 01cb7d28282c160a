[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
read_slang --top jt_swp_formal jt_pkg.sv jt_ing.sv jt_swp.sv jt_swp_formal.sv
prep -top jt_swp_formal
cover: chformal -assert -remove

[files]
../rtl/jt_pkg.sv
../rtl/jt_ing.sv
../rtl/jt_swp.sv
jt_swp_formal.sv
