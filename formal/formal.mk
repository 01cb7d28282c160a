BUILD_DIR ?= build
FORMAL_BUILD = $(abspath $(BUILD_DIR))/formal

# Each run is a proof file and one of its tasks. Every proof file of the
# shaper, in formal/shaper, and of the ACL, in formal/acl, has a prove and a
# cover task.
FORMAL_RUNS := state_forward.prove state_forward.cover swp_bound.prove swp_bound.cover \
  cnt_forward.prove cnt_forward.cover
SHP_FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard formal/shaper/*.sby))))
SHP_FORMAL_RUNS := $(foreach proof,$(SHP_FORMAL_PROOFS),shp_$(proof).prove shp_$(proof).cover)
ACL_FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard formal/acl/*.sby))))
ACL_FORMAL_RUNS := $(foreach proof,$(ACL_FORMAL_PROOFS),acl_$(proof).prove acl_$(proof).cover)

.PHONY: formal formal-shp formal-acl $(FORMAL_RUNS:%=formal-%) $(SHP_FORMAL_RUNS:%=formal-%) \
  $(ACL_FORMAL_RUNS:%=formal-%)

formal: $(FORMAL_RUNS:%=formal-%) $(SHP_FORMAL_RUNS:%=formal-%) $(ACL_FORMAL_RUNS:%=formal-%)
	@echo "formal: $(words $(FORMAL_RUNS) $(SHP_FORMAL_RUNS) $(ACL_FORMAL_RUNS)) runs passed"

formal-shp: $(SHP_FORMAL_RUNS:%=formal-%)
	@echo "formal-shp: $(words $(SHP_FORMAL_RUNS)) runs passed"

formal-acl: $(ACL_FORMAL_RUNS:%=formal-%)
	@echo "formal-acl: $(words $(ACL_FORMAL_RUNS)) runs passed"

# SymbiYosys exits with zero only on a pass, so a failed, undecided or timed-out proof and an
# unreached cover stop the target.
$(FORMAL_RUNS:%=formal-%): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@cd formal && TMPDIR=/tmp sby -f -d $(FORMAL_BUILD)/$* $(basename $*).sby $(patsubst .%,%,$(suffix $*)) \
	  >$(FORMAL_BUILD)/$*.log 2>&1; \
	status=$$?; \
	grep -h "summary: Elapsed clock\|DONE" $(FORMAL_BUILD)/$*.log; \
	[ $$status -eq 0 ] || tail -n 20 $(FORMAL_BUILD)/$*.log; \
	exit $$status

$(SHP_FORMAL_RUNS:%=formal-%): formal-shp_%:
	@mkdir -p $(FORMAL_BUILD)
	@cd formal/shaper && TMPDIR=/tmp sby -f -d $(FORMAL_BUILD)/shp_$* $(basename $*).sby \
	  $(patsubst .%,%,$(suffix $*)) >$(FORMAL_BUILD)/shp_$*.log 2>&1; \
	status=$$?; \
	grep -h "summary: Elapsed clock\|DONE" $(FORMAL_BUILD)/shp_$*.log; \
	[ $$status -eq 0 ] || tail -n 20 $(FORMAL_BUILD)/shp_$*.log; \
	exit $$status

# The ACL proof files read the RTL through the small build's file list, so
# they copy the ACL folder and the RAM wrapper into their work folders.
$(ACL_FORMAL_RUNS:%=formal-%): formal-acl_%:
	@mkdir -p $(FORMAL_BUILD)
	@cd formal/acl && TMPDIR=/tmp sby -f -d $(FORMAL_BUILD)/acl_$* $(basename $*).sby \
	  $(patsubst .%,%,$(suffix $*)) >$(FORMAL_BUILD)/acl_$*.log 2>&1; \
	status=$$?; \
	grep -h "summary: Elapsed clock\|DONE" $(FORMAL_BUILD)/acl_$*.log; \
	[ $$status -eq 0 ] || tail -n 20 $(FORMAL_BUILD)/acl_$*.log; \
	exit $$status
