BUILD_DIR := build
TEST_LIST := dv/tests.list
SHP_TEST_LIST := dv/shaper/tests.list
TB_LIST := dv/tb/jt_tb.f
JOBS ?= $(shell nproc)

# BUILDS
# The parameters of each build are kept in its file list.
PARAMS_full := $(shell sed -n 's/^-G//p' rtl/jt_full.f)
PARAMS_1k := $(shell sed -n 's/^-G//p' rtl/jt_1k.f)
PARAMS_small := $(shell sed -n 's/^-G//p' rtl/jt_small.f)

RTL_LIST := rtl/jt_rtl.f

# SHAPER BUILDS
PARAMS_shp_full := $(shell sed -n 's/^-G//p' rtl/shaper/jt_shp_full.f)
PARAMS_shp_1k := $(shell sed -n 's/^-G//p' rtl/shaper/jt_shp_1k.f)
PARAMS_shp_512 := $(shell sed -n 's/^-G//p' rtl/shaper/jt_shp_512.f)
PARAMS_shp_small := $(shell sed -n 's/^-G//p' rtl/shaper/jt_shp_small.f)
SHP_RTL_LIST := rtl/shaper/jt_shp_rtl.f
SHP_TB_LIST := dv/shaper/tb/jt_shp_tb.f

# ACL BUILDS
ACL_TEST_LIST := dv/acl/tests.list
PARAMS_acl_full := $(shell sed -n 's/^-G//p' rtl/acl/jt_acl_full.f)
PARAMS_acl_reduced := $(shell sed -n 's/^-G//p' rtl/acl/jt_acl_reduced.f)
PARAMS_acl_small := $(shell sed -n 's/^-G//p' rtl/acl/jt_acl_small.f)
ACL_RTL_LIST := rtl/acl/jt_acl_rtl.f
ACL_TB_LIST := dv/acl/tb/jt_acl_tb.f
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
include dv/mutants/mutants.mk

.PHONY: ci lint elab test synth synth-1k synth-shp synth-shp-1k synth-shp-512 synth-acl synth-acl-reduced

# The stages after elaboration run side by side and share JOBS job slots, where make can pass
# them through a named pipe. Coverage starts first for its builds, and each stage's log is
# printed whole when the stage ends.
ci:
	$(MAKE) -j$(JOBS) -O lint elab
ifneq ($(filter jobserver-fifo,$(.FEATURES)),)
	$(MAKE) -j$(JOBS) -O coverage test formal mutants
else
	$(MAKE) test
	$(MAKE) -j$(JOBS) formal
	$(MAKE) coverage
	$(MAKE) mutants
endif

# LINT
lint: lint-full lint-1k lint-small lint-shp-full lint-shp-1k lint-shp-small lint-acl-full lint-acl-reduced \
  lint-acl-small

lint-full lint-1k lint-small: lint-%:
	verilator --lint-only -Wall --top-module jt_top $(addprefix -G,$(PARAMS_$*)) -F $(RTL_LIST) $(MACRO_MODELS)
	slang --quiet -Werror --top jt_top $(addprefix -G ,$(PARAMS_$*)) -F $(RTL_LIST) $(MACRO_MODELS)

lint-shp-full lint-shp-1k lint-shp-small: lint-shp-%:
	verilator --lint-only -Wall --top-module jt_shp_top $(addprefix -G,$(PARAMS_shp_$*)) -F $(SHP_RTL_LIST) \
	  $(MACRO_MODELS)
	slang --quiet -Werror --top jt_shp_top $(addprefix -G ,$(PARAMS_shp_$*)) -F $(SHP_RTL_LIST) \
	  $(MACRO_MODELS)

lint-acl-full lint-acl-reduced lint-acl-small: lint-acl-%:
	verilator --lint-only -Wall --top-module jt_acl_top $(addprefix -G,$(PARAMS_acl_$*)) -F $(ACL_RTL_LIST) \
	  $(MACRO_MODELS)
	slang --quiet -Werror --top jt_acl_top $(addprefix -G ,$(PARAMS_acl_$*)) -F $(ACL_RTL_LIST) \
	  $(MACRO_MODELS)

# ELABORATION
elab:
	$(ELAB) --top jt_top $(addprefix -G,$(PARAMS_full)) -F $(RTL_LIST)
	$(ELAB) --top jt_shp_top $(addprefix -G,$(PARAMS_shp_full)) -F $(SHP_RTL_LIST)
	$(ELAB) --top jt_acl_top $(addprefix -G,$(PARAMS_acl_full)) -F $(ACL_RTL_LIST)

# TESTS
# Every block's list runs as one, unless TEST_LISTS names others.
TEST_LISTS ?= $(TEST_LIST) $(SHP_TEST_LIST) $(ACL_TEST_LIST)

test:
	rm -rf $(BUILD_DIR)/test
	mkdir -p $(BUILD_DIR)/test
	cat $(TEST_LISTS) >$(BUILD_DIR)/test/all.list
	PARAMS_full="$(addprefix -G,$(PARAMS_full))" PARAMS_1k="$(addprefix -G,$(PARAMS_1k))" \
	  PARAMS_small="$(addprefix -G,$(PARAMS_small))" TB_LIST=$(TB_LIST) \
	  PARAMS_shp_full="$(addprefix -G,$(PARAMS_shp_full))" PARAMS_shp_1k="$(addprefix -G,$(PARAMS_shp_1k))" \
	  PARAMS_shp_small="$(addprefix -G,$(PARAMS_shp_small))" SHP_TB_LIST=$(SHP_TB_LIST) \
	  PARAMS_acl_full="$(addprefix -G,$(PARAMS_acl_full))" PARAMS_acl_reduced="$(addprefix -G,$(PARAMS_acl_reduced))" \
	  PARAMS_acl_small="$(addprefix -G,$(PARAMS_acl_small))" ACL_TB_LIST=$(ACL_TB_LIST) \
	  $(TEST_RUNNER) $(BUILD_DIR)/test/all.list $(BUILD_DIR)/test $(JOBS)

# SYNTHESIS
synth: SYNTH_BUILD := full
synth-1k: SYNTH_BUILD := 1k
synth-shp: SYNTH_BUILD := shp_full
synth-shp-1k: SYNTH_BUILD := shp_1k
synth-shp-512: SYNTH_BUILD := shp_512
synth-acl: SYNTH_BUILD := acl_full
synth-acl-reduced: SYNTH_BUILD := acl_reduced
synth synth-1k: SYNTH_TOP := jt_top
synth synth-1k: SYNTH_LIST := $(RTL_LIST)
synth synth-1k: SYNTH_CONSTRAINTS := syn/jt_top.sdc
synth-shp synth-shp-1k synth-shp-512: SYNTH_TOP := jt_shp_top
synth-shp synth-shp-1k synth-shp-512: SYNTH_LIST := $(SHP_RTL_LIST)
synth-shp synth-shp-1k synth-shp-512: SYNTH_CONSTRAINTS := syn/jt_shp_top.sdc
synth-acl synth-acl-reduced: SYNTH_TOP := jt_acl_top
synth-acl synth-acl-reduced: SYNTH_LIST := $(ACL_RTL_LIST)
synth-acl synth-acl-reduced: SYNTH_CONSTRAINTS := syn/jt_acl_top.sdc

synth synth-1k synth-shp synth-shp-1k synth-shp-512 synth-acl synth-acl-reduced:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	rm -rf $(BUILD_DIR)/synth/$(SYNTH_BUILD)
	mkdir -p $(BUILD_DIR)/synth/$(SYNTH_BUILD)
	SYNTH_TOP=$(SYNTH_TOP) SYNTH_OUT=$(BUILD_DIR)/synth/$(SYNTH_BUILD) SYNTH_FILES=$(SYNTH_LIST) \
	  SYNTH_SDC=$(SYNTH_CONSTRAINTS) SYNTH_PARAMS="$(PARAMS_$(SYNTH_BUILD))" SYNTH_LIBS="$(SLOW_LIBS)" \
	  SYNTH_DONT_USE="$(DONT_USE)" SYNTH_THREADS=$(JOBS) \
	  $(SYNTH) >$(BUILD_DIR)/synth/$(SYNTH_BUILD)/synth.log 2>&1; \
	status=$$?; \
	cat $(BUILD_DIR)/synth/$(SYNTH_BUILD)/summary.txt || status=1; \
	[ $$status -eq 0 ] || tail -n 20 $(BUILD_DIR)/synth/$(SYNTH_BUILD)/synth.log; \
	exit $$status
