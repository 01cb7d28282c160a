COVERAGE_MIN := 90

.PHONY: coverage

coverage:
	PARAMS_small="$(addprefix -G,$(PARAMS_small))" PARAMS_1k="$(addprefix -G,$(PARAMS_1k))" \
	  TB_LIST=$(TB_LIST) COVERAGE_MIN=$(COVERAGE_MIN) \
	  sh dv/coverage/run.sh $(TEST_LIST) $(BUILD_DIR)/coverage $(JOBS)
