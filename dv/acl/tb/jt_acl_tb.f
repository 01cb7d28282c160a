jt_acl_tb_defs.sv
jt_acl_tb_if.sv
jt_acl_axi_if.sv
jt_acl_table_model.sv
jt_acl_coverage.sv
jt_acl_scoreboard.sv
jt_acl_rules.sv
jt_acl_rule_model.sv
jt_acl_firmware.sv
jt_acl_axi_host.sv
jt_acl_env.sv
jt_acl_test_base.sv
jt_acl_tests.sv
../tests/basic/jt_acl_basic_tests.sv
../tests/edit/jt_acl_edit_tests.sv
../tests/directed/jt_acl_limit_tests.sv
../tests/directed/jt_acl_probe_tests.sv
../tests/directed/jt_acl_cover_tests.sv
../tests/directed/jt_acl_reset_tests.sv
jt_acl_test_list.sv
tb_acl.sv
