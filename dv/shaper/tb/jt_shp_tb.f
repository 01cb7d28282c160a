jt_shp_tb_defs.sv
jt_shp_tb_if.sv
jt_shp_axi_if.sv
jt_shp_model.sv
jt_shp_qm.sv
jt_shp_coverage.sv
jt_shp_scoreboard.sv
jt_shp_axi_host.sv
jt_shp_env.sv
jt_shp_test_base.sv
jt_shp_tests.sv
../tests/basic/jt_shp_basic_tests.sv
../tests/directed/jt_shp_directed_base.sv
../tests/directed/jt_shp_directed_tests.sv
../tests/directed/jt_shp_limit_tests.sv
../tests/directed/jt_shp_measure_tests.sv
../tests/directed/jt_shp_refill_tests.sv
../tests/directed/jt_shp_held_tests.sv
../tests/stress/jt_shp_stress_tests.sv
../tests/checks/jt_shp_check_tests.sv
jt_shp_test_list.sv
tb_shp.sv
