[tasks]
prove
cover

[options]
# Under the full load of the CI job pool a run can take three times as long as alone.
timeout 3600
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 26
cover: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang --top jt_acl_top_formal -F rtl/acl/jt_acl_small.f -G WATCHED_TABLE=1 jt_acl_top_formal.sv
hierarchy -top jt_acl_top_formal
proc
flatten
check -assert
prep -top jt_acl_top_formal
cutpoint c:dut.u_root.u_memory.g_flops.memory c:dut.g_level?2?.u_lvl.u_memory.g_flops.memory c:dut.u_bkt.g_way*.u_ram.g_flops.memory c:dut.u_res.u_result_memory.g_flops.memory c:dut.u_spl.entry_fields w:dut.u_root.lvl_down_walk
cover: chformal -assert -remove
prove: splitcells
opt_clean

[files]
rtl/acl ../../rtl/acl
rtl/jt_ram_1rw.sv ../../rtl/jt_ram_1rw.sv
jt_acl_top_formal.sv
