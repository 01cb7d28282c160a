BUILD_DIR := build
TEST_LIST := dv/tests.list
TB_LIST := dv/tb/jt_tb.f
JOBS ?= $(shell nproc)

# BUILDS
# The parameters of each build are kept in its file list.
PARAMS_full := $(shell sed -n 's/^-G//p' rtl/jt_full.f)
PARAMS_1k := $(shell sed -n 's/^-G//p' rtl/jt_1k.f)
PARAMS_small := $(shell sed -n 's/^-G//p' rtl/jt_small.f)

RTL_LIST := rtl/jt_rtl.f
MACROS := fakeram7_2048x39 fakeregfile_64x64
MACRO_MODELS := $(MACROS:%=rtl/models/%.v)

# ASAP7 SLOW CORNER
# The macros come last because the first library sets the units.
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
CELL_LIBS := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
SLOW_LIBS = $(CELL_LIBS:%=$(ASAP7_LIB_DIR)/asap7sc7p5t_%) $(MACROS:%=$(ASAP7_LIB_DIR)/%.lib)
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

include tools/tools.mk
include tools/pnr.mk
include formal/formal.mk
include dv/coverage/coverage.mk

.PHONY: ci lint elab test synth synth-1k mutants

ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) test
	$(MAKE) formal
	$(MAKE) coverage
	$(MAKE) mutants

# LINT
lint: lint-full lint-1k lint-small

lint-%:
	verilator --lint-only -Wall --top-module jt_top $(addprefix -G,$(PARAMS_$*)) -F $(RTL_LIST) $(MACRO_MODELS)
	slang --quiet -Werror --top jt_top $(addprefix -G ,$(PARAMS_$*)) -F $(RTL_LIST) $(MACRO_MODELS)

# ELABORATION
elab:
	$(ELAB) --top jt_top $(addprefix -G,$(PARAMS_full)) -F $(RTL_LIST)

# TESTS
test:
	rm -rf $(BUILD_DIR)/test
	PARAMS_full="$(addprefix -G,$(PARAMS_full))" PARAMS_1k="$(addprefix -G,$(PARAMS_1k))" \
	  PARAMS_small="$(addprefix -G,$(PARAMS_small))" TB_LIST=$(TB_LIST) \
	  $(TEST_RUNNER) $(TEST_LIST) $(BUILD_DIR)/test $(JOBS)

# SYNTHESIS
synth: SYNTH_BUILD := full
synth-1k: SYNTH_BUILD := 1k

synth synth-1k:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	rm -rf $(BUILD_DIR)/synth/$(SYNTH_BUILD)
	mkdir -p $(BUILD_DIR)/synth/$(SYNTH_BUILD)
	SYNTH_TOP=jt_top SYNTH_OUT=$(BUILD_DIR)/synth/$(SYNTH_BUILD) SYNTH_FILES=$(RTL_LIST) \
	  SYNTH_SDC=syn/jt_top.sdc SYNTH_PARAMS="$(PARAMS_$(SYNTH_BUILD))" SYNTH_LIBS="$(SLOW_LIBS)" \
	  SYNTH_DONT_USE="$(DONT_USE)" SYNTH_THREADS=$(JOBS) \
	  $(SYNTH) >$(BUILD_DIR)/synth/$(SYNTH_BUILD)/synth.log 2>&1; \
	status=$$?; \
	cat $(BUILD_DIR)/synth/$(SYNTH_BUILD)/summary.txt || status=1; \
	[ $$status -eq 0 ] || tail -n 20 $(BUILD_DIR)/synth/$(SYNTH_BUILD)/synth.log; \
	exit $$status

# MUTANTS
mutants:
	sh dv/mutants/run.sh
