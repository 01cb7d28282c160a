[tasks]
prove
cover

[options]
# Under the full load of the CI job pool a run can take three times as long as alone.
timeout 3600
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12
cover: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang --top jt_acl_best_formal -F rtl/acl/jt_acl_rtl.f -G SELECT=0 jt_acl_best_formal.sv
hierarchy -top jt_acl_best_formal
proc
flatten
check -assert
prep -top jt_acl_best_formal
cover: chformal -assert -remove

[files]
rtl/acl ../../rtl/acl
rtl/jt_ram_1rw.sv ../../rtl/jt_ram_1rw.sv
jt_acl_best_formal.sv
