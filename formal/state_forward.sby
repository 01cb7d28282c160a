[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top jt_state_formal jt_pkg.sv jt_haz.sv jt_dec.sv jt_state_formal.sv
prep -top jt_state_formal
cover: chformal -assert -remove

[files]
../rtl/jt_pkg.sv
../rtl/jt_haz.sv
../rtl/jt_dec.sv
jt_state_formal.sv
