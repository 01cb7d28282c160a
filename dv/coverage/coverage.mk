COVERAGE_MIN := 90

.PHONY: coverage coverage-policer coverage-shaper coverage-acl

# Every block is measured even when another fails, and the target fails if any does.
# Under make -j they run side by side.
coverage:
	$(MAKE) --no-print-directory -k coverage-policer coverage-shaper coverage-acl

coverage-policer:
	PARAMS_small="$(addprefix -G,$(PARAMS_small))" PARAMS_1k="$(addprefix -G,$(PARAMS_1k))" \
	  TB_LIST=$(TB_LIST) COVERAGE_MIN=$(COVERAGE_MIN) \
	  sh dv/coverage/run.sh policer $(TEST_LIST) $(BUILD_DIR)/coverage/policer $(JOBS)

coverage-shaper:
	PARAMS_shp_small="$(addprefix -G,$(PARAMS_shp_small))" \
	  PARAMS_shp_1k="$(addprefix -G,$(PARAMS_shp_1k))" SHP_TB_LIST=$(SHP_TB_LIST) \
	  COVERAGE_MIN=$(COVERAGE_MIN) \
	  sh dv/coverage/run.sh shaper $(SHP_TEST_LIST) $(BUILD_DIR)/coverage/shaper $(JOBS)

coverage-acl:
	PARAMS_acl_small="$(addprefix -G,$(PARAMS_acl_small))" \
	  PARAMS_acl_reduced="$(addprefix -G,$(PARAMS_acl_reduced))" ACL_TB_LIST=$(ACL_TB_LIST) \
	  COVERAGE_MIN=$(COVERAGE_MIN) \
	  sh dv/coverage/run.sh acl $(ACL_TEST_LIST) $(BUILD_DIR)/coverage/acl $(JOBS)
