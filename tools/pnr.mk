comma := ,
space := $() $()

# SHARED STEPS
# Every block runs the same layout, equivalence and gate-level recipes. A
# recipe takes the prefix of the block's variables (PNR, SHP_PNR, ACL_PNR).

# laypnr stands in for openroad under the stock flow. The synthesized netlist
# is placed as the flow's synthesis result, and -o keeps make from redoing it.
# A hook keeps the virtual clock of the port delays on the clock tree.
define pnr_flow
$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/$($(1)_CONFIG) $($(1)_CONFIG_VARIABLES) WORK_HOME=$($(1)_FLOW_WORK) \
  OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_THREADS) POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_align.tcl \
  SYNTH_NETLIST_FILES=$($(1)_FLOW_NETLIST) SDC_FILE=$(CURDIR)/$($(1)_SDC) \
  -o $($(1)_RESULTS)/1_2_yosys.v -o $($(1)_RESULTS)/1_2_yosys.sdc
endef

# The three steps run even where one fails, so that each reports. The target
# that calls this starts the line with +, because make does not see a $(MAKE)
# inside a call and would neither run it under -n nor pass it the job server.
define pnr_steps
@status=0; \
for step in $(1)-layout $(1)-equiv $(1)-gates; do \
  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$step || status=1; \
done; \
exit $$status
endef

define pnr_layout
@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
@test -f $($(1)_NETLIST) || { echo "$($(1)_NETLIST) is missing, run make $($(1)_SYNTH)"; exit 1; }
rm -rf $($(1)_FLOW_WORK) $($(1)_BUILD)/layout.txt
mkdir -p $($(1)_RESULTS)
cp -p $($(1)_NETLIST) $($(1)_RESULTS)/1_2_yosys.v
cp -p $($(1)_SDC) $($(1)_RESULTS)/1_2_yosys.sdc
@start=$$(date +%s); \
$(call pnr_flow,$(1)) finish >$($(1)_BUILD)/flow.log 2>&1; \
status=$$?; \
echo "run time: $$(($$(date +%s) - start)) s" >$($(1)_BUILD)/layout.txt; \
if [ -f $($(1)_REPORTS)/signoff.txt ]; then \
  cat $($(1)_REPORTS)/signoff.txt >>$($(1)_BUILD)/layout.txt; \
else \
  status=1; \
  echo "FAIL: the flow stopped before the sign-off checks" >>$($(1)_BUILD)/layout.txt; \
  [ -f $($(1)_REPORTS)/5_route_drc.rpt ] && echo "router DRC violations: $$(grep -c 'violation type:' $($(1)_REPORTS)/5_route_drc.rpt)" >>$($(1)_BUILD)/layout.txt; \
fi; \
cat $($(1)_BUILD)/layout.txt; \
[ $$status -eq 0 ] || tail -n 20 $($(1)_BUILD)/flow.log; \
exit $$status
endef

# Both the synthesized and the routed netlist are proved against the RTL.
define pnr_equiv
rm -rf $($(1)_EQUIV)
mkdir -p $($(1)_EQUIV)/in
gatesyn ref --top $($(1)_TOP) $(addprefix -G,$($(1)_PARAMS)) $(addprefix --blackbox ,$(MACROS)) \
  --findings $($(1)_EQUIV)/in/ref.findings -o $($(1)_EQUIV)/in/ref.v -F $($(1)_RTL_LIST) $(MACRO_MODELS) \
  >$($(1)_EQUIV)/ref.log 2>&1
cp $($(1)_NETLIST) $($(1)_EQUIV)/in/synthesized.v
cp $($(1)_RESULTS)/6_final.v $($(1)_EQUIV)/in/routed.v
@status=0; \
for netlist in synthesized routed; do \
  sed -e "s|@NETLIST@|in/$$netlist.v|" -e "s|@LIBERTY@|$(PNR_EQUIV_LIBERTY)|" -e "s|@TOP@|$($(1)_TOP)|" \
    $($(1)_EQUIV_EDIT) tools/equiv_job.yaml >$($(1)_EQUIV)/$$netlist.yaml; \
  (cd $($(1)_EQUIV) && exec eqcheck --config $$netlist.yaml) >$($(1)_EQUIV)/$$netlist.log 2>&1; \
  result=$$?; \
  echo "$$netlist netlist: exit $$result, $$(grep -m1 'Verdict:' $($(1)_EQUIV)/$$netlist.log | sed 's/.*Verdict: //' | cut -c1-60)"; \
  [ $$result -eq 0 ] || status=1; \
done; \
exit $$status
endef

# The block's gate-level tests run on the synthesized and on the routed netlist
# from unknown register and memory contents, and the shell checks the control
# outputs after reset. JT_NETLIST leaves out the testbench backdoors, which name
# RTL hierarchy.
define pnr_gates
rm -rf $($(1)_GATES)
mkdir -p $($(1)_GATES)
@status=0; \
for netlist in synthesized routed; do \
  case $$netlist in synthesized) source=$($(1)_NETLIST) ;; routed) source=$($(1)_RESULTS)/6_final.v ;; esac; \
  mkdir -p $($(1)_GATES)/$$netlist; \
  sed 's/^module $($(1)_TOP) *(/module $($(1)_TOP)_netlist(/' $$source >$($(1)_GATES)/$$netlist/$($(1)_TOP)_netlist.v; \
  for test in $($(1)_GATE_TESTS); do \
    log=$($(1)_GATES)/$$netlist/$$test.log; \
    result=0; \
    grep -q '^module $($(1)_TOP)_netlist(' $($(1)_GATES)/$$netlist/$($(1)_TOP)_netlist.v || result=1; \
    (cd $($(1)_GATES)/$$netlist && exec poppy sim -DJT_NETLIST $(CURDIR)/$($(1)_PACKAGE) \
      $(CURDIR)/dv/gates/$($(1)_TOP)_netlist_shell.sv $($(1)_TOP)_netlist.v $(MACRO_MODELS:%=$(CURDIR)/%) \
      $(ASAP7_CELL_MODELS) $($(1)_BENCH) -nospecify --seed 1 +TEST=$$test) >$$log 2>&1 || result=1; \
    grep -q '^\(ERROR\|FATAL\):' $$log && result=1; \
    grep -q "^$$test: PASSED" $$log || result=1; \
    grep -q '^netlist shell: control outputs known' $$log || result=1; \
    if [ $$result -eq 0 ]; then \
      echo "gate-level $$test test, $$netlist netlist: PASS"; \
    else \
      status=1; \
      echo "gate-level $$test test, $$netlist netlist: FAIL"; \
      tail -n 20 $$log; \
    fi; \
  done; \
done; \
exit $$status
endef

# EQUIVALENCE
PNR_EQUIV_LIBS = $(CELL_LIBS:%=$(ASAP7_LIB_DIR)/asap7sc7p5t_%)
PNR_EQUIV_LIBERTY = [$(subst $(space),$(comma)$(space),$(strip $(foreach lib,$(PNR_EQUIV_LIBS),'$(lib)')))]

# GATE-LEVEL SIMULATION
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)

# POLICER
PNR_THREADS ?= 6
PNR_TOP = jt_top
PNR_SYNTH = synth-1k
PNR_PARAMS = $(PARAMS_1k)
PNR_RTL_LIST = $(RTL_LIST)
PNR_BUILD = $(BUILD_DIR)/pnr
PNR_FLOW_WORK = $(abspath $(PNR_BUILD))/flow
PNR_RESULTS = $(PNR_FLOW_WORK)/results/asap7/jt_top_1k/base
PNR_REPORTS = $(PNR_FLOW_WORK)/reports/asap7/jt_top_1k/base
PNR_NETLIST = $(BUILD_DIR)/synth/1k/jt_top.v
PNR_FLOW_NETLIST = $(abspath $(PNR_NETLIST))
PNR_SDC = syn/jt_top.sdc
PNR_CONFIG = syn/pnr/config.mk
PNR_CONFIG_VARIABLES =
PNR_EQUIV = $(PNR_BUILD)/equiv
PNR_EQUIV_EDIT =
PNR_GATES = $(PNR_BUILD)/gates
PNR_PACKAGE = rtl/jt_pkg.sv
PNR_GATE_TESTS = smoke
PNR_BENCH = -F $(CURDIR)/$(TB_LIST) $(CURDIR)/dv/tb/jt_regs_dpi.c --c-include $(CURDIR)/sw \
  --top tb $(addprefix -G,$(PARAMS_1k))

.PHONY: pnr pnr-layout pnr-equiv pnr-gates

pnr: synth-1k
	+$(call pnr_steps,pnr)

pnr-layout:
	$(call pnr_layout,PNR)

pnr-equiv:
	$(call pnr_equiv,PNR)

pnr-gates:
	$(call pnr_gates,PNR)

# SHAPER
# The layout runs at 1,024 queues by default, SHP_PNR_SIZE=512 selects the
# smaller build.
SHP_PNR_SIZE ?= 1k
ifeq ($(filter 1k 512,$(SHP_PNR_SIZE)),)
$(error SHP_PNR_SIZE must be 1k or 512)
endif
SHP_PNR_BUILD_NAME = shp_$(SHP_PNR_SIZE)
SHP_PNR_TOP = jt_shp_top
SHP_PNR_SYNTH = synth-shp-$(SHP_PNR_SIZE)
SHP_PNR_PARAMS = $(PARAMS_$(SHP_PNR_BUILD_NAME))
SHP_PNR_RTL_LIST = $(SHP_RTL_LIST)
SHP_PNR_BUILD = $(abspath $(BUILD_DIR))/pnr-shp
SHP_PNR_FLOW_WORK = $(SHP_PNR_BUILD)/flow
SHP_PNR_RESULTS = $(SHP_PNR_FLOW_WORK)/results/asap7/jt_shp_top_$(SHP_PNR_SIZE)/base
SHP_PNR_REPORTS = $(SHP_PNR_FLOW_WORK)/reports/asap7/jt_shp_top_$(SHP_PNR_SIZE)/base
SHP_PNR_NETLIST = $(abspath $(BUILD_DIR))/synth/$(SHP_PNR_BUILD_NAME)/jt_shp_top.v
SHP_PNR_FLOW_NETLIST = $(SHP_PNR_NETLIST)
SHP_PNR_SDC = syn/jt_shp_top.sdc
SHP_PNR_CONFIG = syn/pnr/shaper.mk
SHP_PNR_CONFIG_VARIABLES = SHP_PNR_SIZE=$(SHP_PNR_SIZE)
SHP_PNR_EQUIV = $(SHP_PNR_BUILD)/equiv
SHP_PNR_EQUIV_EDIT = -e "s|^threads: .*|threads: $(PNR_THREADS)|"
SHP_PNR_GATES = $(SHP_PNR_BUILD)/gates
SHP_PNR_PACKAGE = rtl/shaper/jt_shp_pkg.sv
SHP_PNR_GATE_TESTS = smoke
SHP_PNR_BENCH = -F $(CURDIR)/$(SHP_TB_LIST) --top tb_shp $(addprefix -G,$(SHP_PNR_PARAMS)) \
  $(addprefix -DJT_NETLIST_,$(SHP_PNR_PARAMS))

.PHONY: pnr-shp pnr-shp-layout pnr-shp-equiv pnr-shp-gates

pnr-shp: synth-shp-$(SHP_PNR_SIZE)
	+$(call pnr_steps,pnr-shp)

pnr-shp-layout:
	$(call pnr_layout,SHP_PNR)

pnr-shp-equiv:
	$(call pnr_equiv,SHP_PNR)

pnr-shp-gates:
	$(call pnr_gates,SHP_PNR)

# ACL LOOKUP
# The layout runs at the reduced build. The reference build has 86,000 cells,
# and past 40,000 a block may be laid out at a reduced size.
ACL_PNR_TOP = jt_acl_top
ACL_PNR_SYNTH = synth-acl-reduced
ACL_PNR_PARAMS = $(PARAMS_acl_reduced)
ACL_PNR_RTL_LIST = $(ACL_RTL_LIST)
ACL_PNR_BUILD = $(abspath $(BUILD_DIR))/pnr-acl
ACL_PNR_FLOW_WORK = $(ACL_PNR_BUILD)/flow
ACL_PNR_RESULTS = $(ACL_PNR_FLOW_WORK)/results/asap7/jt_acl_top_reduced/base
ACL_PNR_REPORTS = $(ACL_PNR_FLOW_WORK)/reports/asap7/jt_acl_top_reduced/base
ACL_PNR_NETLIST = $(abspath $(BUILD_DIR))/synth/acl_reduced/jt_acl_top.v
ACL_PNR_FLOW_NETLIST = $(ACL_PNR_NETLIST)
ACL_PNR_SDC = syn/jt_acl_top.sdc
ACL_PNR_CONFIG = syn/pnr/acl.mk
ACL_PNR_CONFIG_VARIABLES =
ACL_PNR_EQUIV = $(ACL_PNR_BUILD)/equiv
ACL_PNR_EQUIV_EDIT = -e "s|^threads: .*|threads: $(PNR_THREADS)|"
ACL_PNR_GATES = $(ACL_PNR_BUILD)/gates
ACL_PNR_PACKAGE = rtl/acl/jt_acl_pkg.sv
# four_state sends keys before the host writes anything, so its first results
# carry the global default's reset value.
ACL_PNR_GATE_TESTS = smoke four_state
ACL_PNR_BENCH = -F $(CURDIR)/$(ACL_TB_LIST) --top tb_acl $(addprefix -G,$(ACL_PNR_PARAMS)) \
  $(addprefix -DJT_NETLIST_,$(ACL_PNR_PARAMS))

.PHONY: pnr-acl pnr-acl-layout pnr-acl-equiv pnr-acl-gates

pnr-acl: synth-acl-reduced
	+$(call pnr_steps,pnr-acl)

pnr-acl-layout:
	$(call pnr_layout,ACL_PNR)

pnr-acl-equiv:
	$(call pnr_equiv,ACL_PNR)

pnr-acl-gates:
	$(call pnr_gates,ACL_PNR)
