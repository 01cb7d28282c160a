.PHONY: mutants mutants-equiv mutants-equiv-m47 mutants-equiv-m54 mutants-equiv-m62

mutants:
	sh dv/mutants/run.sh

# EQUIVALENT ROWS
# Each row is applied to a copy of the RTL in the build folder. M47 and M62
# are miters of the selector in SymbiYosys, M54 is an eqy run on the update
# unit, and M60 is the control run that must fail in the same setup as M54.
EQUIV_BUILD = $(abspath $(BUILD_DIR))/mutants-equiv
EQUIV_TASKS_m47 := prove cover control
EQUIV_TASKS_m62 := prove cover
EQUIV_TIMEOUT := 1800

mutants-equiv: mutants-equiv-m47 mutants-equiv-m54 mutants-equiv-m62
	@echo "mutants-equiv: M47, M54 and M62 proved equivalent"

# SymbiYosys exits with zero only where a task ends as expected, so a failed,
# undecided or timed-out proof, an unreached cover and a control run that
# passes all stop the target.
mutants-equiv-m47 mutants-equiv-m62: mutants-equiv-%:
	@sh dv/mutants/equiv/prepare.sh $(subst m,M,$*) $(EQUIV_BUILD)/$*
	@for task in $(EQUIV_TASKS_$*); do \
	  (cd dv/mutants/equiv && MUTANT_DIR=$(EQUIV_BUILD)/$* \
	    sby -f -d $(EQUIV_BUILD)/$*/$$task $*.sby $$task >$(EQUIV_BUILD)/$*/$$task.log 2>&1); \
	  status=$$?; \
	  echo "$(subst m,M,$*) $$task: $$(grep -h "DONE" $(EQUIV_BUILD)/$*/$$task.log)$$([ $$task != control ] || \
	    echo ", a failure as expected")"; \
	  [ $$status -eq 0 ] || { tail -n 20 $(EQUIV_BUILD)/$*/$$task.log; exit 1; }; \
	done

# eqy leaves a file named after its result in its work folder. The control
# counts only where that result is FAIL, not an error.
mutants-equiv-m54:
	@sh dv/mutants/equiv/prepare.sh M54 $(EQUIV_BUILD)/m54
	@sh dv/mutants/equiv/prepare.sh M60 $(EQUIV_BUILD)/m60
	@cd $(EQUIV_BUILD)/m54 && timeout $(EQUIV_TIMEOUT) eqy -f -j 2 -d work $(CURDIR)/dv/mutants/equiv/m54.eqy \
	  >eqy.log 2>&1; \
	status=$$?; \
	echo "M54 eqy: $$(grep -h "DONE" eqy.log)"; \
	[ $$status -eq 0 ] && [ -f work/PASS ] || { tail -n 20 eqy.log; exit 1; }
	@cd $(EQUIV_BUILD)/m60 && timeout $(EQUIV_TIMEOUT) eqy -f -j 2 -d work $(CURDIR)/dv/mutants/equiv/m54.eqy \
	  >eqy.log 2>&1; \
	status=$$?; \
	echo "M60 control eqy: $$(grep -h "DONE" eqy.log), $$(grep -c "Failed to prove equivalence of partition" eqy.log) partitions differ"; \
	[ $$status -ne 0 ] && [ -f work/FAIL ] || { tail -n 20 eqy.log; exit 1; }
