jt_tb_if.sv
jt_axi_if.sv
jt_axi_regs.sv
jt_axi_host.sv
jt_model.sv
jt_model_check.sv
jt_coverage.sv
jt_scoreboard.sv
jt_drivers.sv
jt_monitor.sv
jt_env.sv
jt_test_base.sv
../tests/host/jt_host_tests.sv
jt_tests.sv
../tests/soak/jt_soak_tests.sv
jt_tb_top.sv
