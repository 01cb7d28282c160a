PNR_BUILD = $(BUILD_DIR)/pnr
PNR_FLOW_WORK = $(abspath $(PNR_BUILD))/flow
PNR_RESULTS = $(PNR_FLOW_WORK)/results/asap7/jt_top_1k/base
PNR_REPORTS = $(PNR_FLOW_WORK)/reports/asap7/jt_top_1k/base
PNR_NETLIST = $(BUILD_DIR)/synth/1k/jt_top.v
PNR_SDC = syn/jt_top.sdc
PNR_THREADS ?= 6

# LAYOUT
# laypnr stands in for openroad under the stock flow. The synthesized netlist
# is placed as the flow's synthesis result, and -o keeps make from redoing it.
# A hook keeps the virtual clock of the port delays on the clock tree.
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(PNR_FLOW_WORK) \
  OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_THREADS) POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_align.tcl \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) SDC_FILE=$(CURDIR)/$(PNR_SDC) \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# EQUIVALENCE
PNR_EQUIV = $(PNR_BUILD)/equiv
PNR_EQUIV_LIBS = $(CELL_LIBS:%=$(ASAP7_LIB_DIR)/asap7sc7p5t_%)
comma := ,
space := $() $()
PNR_EQUIV_LIBERTY = [$(subst $(space),$(comma)$(space),$(strip $(foreach lib,$(PNR_EQUIV_LIBS),'$(lib)')))]

# GATE-LEVEL SIMULATION
PNR_GATES = $(PNR_BUILD)/gates
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)

.PHONY: pnr pnr-layout pnr-equiv pnr-gates

# The three steps run even where one fails, so that each reports.
pnr: synth-1k
	@status=0; \
	for step in pnr-layout pnr-equiv pnr-gates; do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$step || status=1; \
	done; \
	exit $$status

pnr-layout:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "$(PNR_NETLIST) is missing, run make synth-1k"; exit 1; }
	rm -rf $(PNR_FLOW_WORK) $(PNR_BUILD)/layout.txt
	mkdir -p $(PNR_RESULTS)
	cp -p $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp -p $(PNR_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@start=$$(date +%s); \
	$(PNR_FLOW) finish >$(PNR_BUILD)/flow.log 2>&1; \
	status=$$?; \
	echo "run time: $$(($$(date +%s) - start)) s" >$(PNR_BUILD)/layout.txt; \
	if [ -f $(PNR_REPORTS)/signoff.txt ]; then \
	  cat $(PNR_REPORTS)/signoff.txt >>$(PNR_BUILD)/layout.txt; \
	else \
	  status=1; \
	  echo "FAIL: the flow stopped before the sign-off checks" >>$(PNR_BUILD)/layout.txt; \
	  [ -f $(PNR_REPORTS)/5_route_drc.rpt ] && echo "router DRC violations: $$(grep -c 'violation type:' $(PNR_REPORTS)/5_route_drc.rpt)" >>$(PNR_BUILD)/layout.txt; \
	fi; \
	cat $(PNR_BUILD)/layout.txt; \
	[ $$status -eq 0 ] || tail -n 20 $(PNR_BUILD)/flow.log; \
	exit $$status

# Both the synthesized and the routed netlist are proved against the RTL.
pnr-equiv:
	rm -rf $(PNR_EQUIV)
	mkdir -p $(PNR_EQUIV)/in
	gatesyn ref --top jt_top $(addprefix -G,$(PARAMS_1k)) $(addprefix --blackbox ,$(MACROS)) \
	  --findings $(PNR_EQUIV)/in/ref.findings -o $(PNR_EQUIV)/in/ref.v -F $(RTL_LIST) $(MACRO_MODELS) \
	  >$(PNR_EQUIV)/ref.log 2>&1
	cp $(PNR_NETLIST) $(PNR_EQUIV)/in/synthesized.v
	cp $(PNR_RESULTS)/6_final.v $(PNR_EQUIV)/in/routed.v
	@status=0; \
	for netlist in synthesized routed; do \
	  sed -e "s|@NETLIST@|in/$$netlist.v|" -e "s|@LIBERTY@|$(PNR_EQUIV_LIBERTY)|" -e "s|@TOP@|jt_top|" \
	    tools/equiv_job.yaml >$(PNR_EQUIV)/$$netlist.yaml; \
	  (cd $(PNR_EQUIV) && exec eqcheck --config $$netlist.yaml) >$(PNR_EQUIV)/$$netlist.log 2>&1; \
	  result=$$?; \
	  echo "$$netlist netlist: exit $$result, $$(grep -m1 'Verdict:' $(PNR_EQUIV)/$$netlist.log | sed 's/.*Verdict: //' | cut -c1-60)"; \
	  [ $$result -eq 0 ] || status=1; \
	done; \
	exit $$status

# The smoke test runs on the synthesized and on the routed netlist from unknown
# register and memory contents, and the shell checks the control outputs after
# reset. JT_NETLIST leaves out the testbench backdoor, which names RTL hierarchy.
pnr-gates:
	rm -rf $(PNR_GATES)
	mkdir -p $(PNR_GATES)
	@status=0; \
	for netlist in synthesized routed; do \
	  case $$netlist in synthesized) source=$(PNR_NETLIST) ;; routed) source=$(PNR_RESULTS)/6_final.v ;; esac; \
	  mkdir -p $(PNR_GATES)/$$netlist; \
	  sed 's/^module jt_top *(/module jt_top_netlist(/' $$source >$(PNR_GATES)/$$netlist/jt_top_netlist.v; \
	  log=$(PNR_GATES)/$$netlist/smoke.log; \
	  result=0; \
	  grep -q '^module jt_top_netlist(' $(PNR_GATES)/$$netlist/jt_top_netlist.v || result=1; \
	  (cd $(PNR_GATES)/$$netlist && exec poppy sim -DJT_NETLIST $(CURDIR)/rtl/jt_pkg.sv \
	    $(CURDIR)/dv/gates/jt_top_netlist_shell.sv jt_top_netlist.v $(MACRO_MODELS:%=$(CURDIR)/%) \
	    $(ASAP7_CELL_MODELS) -F $(CURDIR)/$(TB_LIST) $(CURDIR)/dv/tb/jt_regs_dpi.c --c-include $(CURDIR)/sw \
	    --top tb $(addprefix -G,$(PARAMS_1k)) -nospecify --seed 1 +TEST=smoke) >$$log 2>&1 || result=1; \
	  grep -q '^\(ERROR\|FATAL\):' $$log && result=1; \
	  grep -q '^smoke: PASSED' $$log || result=1; \
	  grep -q '^netlist shell: control outputs known' $$log || result=1; \
	  if [ $$result -eq 0 ]; then \
	    echo "gate-level smoke test, $$netlist netlist: PASS"; \
	  else \
	    status=1; \
	    echo "gate-level smoke test, $$netlist netlist: FAIL"; \
	    tail -n 20 $$log; \
	  fi; \
	done; \
	exit $$status

# SHAPER LAYOUT
# The layout runs at 1,024 queues by default, SHP_PNR_SIZE=512 selects the
# smaller build.
SHP_PNR_SIZE ?= 1k
ifeq ($(filter 1k 512,$(SHP_PNR_SIZE)),)
$(error SHP_PNR_SIZE must be 1k or 512)
endif
SHP_PNR_BUILD_NAME = shp_$(SHP_PNR_SIZE)
SHP_PNR_BUILD = $(abspath $(BUILD_DIR))/pnr-shp
SHP_PNR_FLOW_WORK = $(SHP_PNR_BUILD)/flow
SHP_PNR_RESULTS = $(SHP_PNR_FLOW_WORK)/results/asap7/jt_shp_top_$(SHP_PNR_SIZE)/base
SHP_PNR_REPORTS = $(SHP_PNR_FLOW_WORK)/reports/asap7/jt_shp_top_$(SHP_PNR_SIZE)/base
SHP_PNR_NETLIST = $(abspath $(BUILD_DIR))/synth/$(SHP_PNR_BUILD_NAME)/jt_shp_top.v
SHP_PNR_SDC = syn/jt_shp_top.sdc
SHP_PNR_PARAMS = $(PARAMS_$(SHP_PNR_BUILD_NAME))

SHP_PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/shaper.mk SHP_PNR_SIZE=$(SHP_PNR_SIZE) WORK_HOME=$(SHP_PNR_FLOW_WORK) \
  OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_THREADS) POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_align.tcl \
  SYNTH_NETLIST_FILES=$(SHP_PNR_NETLIST) SDC_FILE=$(CURDIR)/$(SHP_PNR_SDC) \
  -o $(SHP_PNR_RESULTS)/1_2_yosys.v -o $(SHP_PNR_RESULTS)/1_2_yosys.sdc

SHP_PNR_EQUIV = $(SHP_PNR_BUILD)/equiv
SHP_PNR_GATES = $(SHP_PNR_BUILD)/gates

.PHONY: pnr-shp pnr-shp-layout pnr-shp-equiv pnr-shp-gates

pnr-shp: synth-shp-$(SHP_PNR_SIZE)
	@status=0; \
	for step in pnr-shp-layout pnr-shp-equiv pnr-shp-gates; do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$step || status=1; \
	done; \
	exit $$status

pnr-shp-layout:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	@test -f $(SHP_PNR_NETLIST) || { echo "$(SHP_PNR_NETLIST) is missing, run make synth-shp-$(SHP_PNR_SIZE)"; exit 1; }
	rm -rf $(SHP_PNR_FLOW_WORK) $(SHP_PNR_BUILD)/layout.txt
	mkdir -p $(SHP_PNR_RESULTS)
	cp -p $(SHP_PNR_NETLIST) $(SHP_PNR_RESULTS)/1_2_yosys.v
	cp -p $(SHP_PNR_SDC) $(SHP_PNR_RESULTS)/1_2_yosys.sdc
	@start=$$(date +%s); \
	$(SHP_PNR_FLOW) finish >$(SHP_PNR_BUILD)/flow.log 2>&1; \
	status=$$?; \
	echo "run time: $$(($$(date +%s) - start)) s" >$(SHP_PNR_BUILD)/layout.txt; \
	if [ -f $(SHP_PNR_REPORTS)/signoff.txt ]; then \
	  cat $(SHP_PNR_REPORTS)/signoff.txt >>$(SHP_PNR_BUILD)/layout.txt; \
	else \
	  status=1; \
	  echo "FAIL: the flow stopped before the sign-off checks" >>$(SHP_PNR_BUILD)/layout.txt; \
	  [ -f $(SHP_PNR_REPORTS)/5_route_drc.rpt ] && echo "router DRC violations: $$(grep -c 'violation type:' $(SHP_PNR_REPORTS)/5_route_drc.rpt)" >>$(SHP_PNR_BUILD)/layout.txt; \
	fi; \
	cat $(SHP_PNR_BUILD)/layout.txt; \
	[ $$status -eq 0 ] || tail -n 20 $(SHP_PNR_BUILD)/flow.log; \
	exit $$status

pnr-shp-equiv:
	rm -rf $(SHP_PNR_EQUIV)
	mkdir -p $(SHP_PNR_EQUIV)/in
	gatesyn ref --top jt_shp_top $(addprefix -G,$(SHP_PNR_PARAMS)) $(addprefix --blackbox ,$(MACROS)) \
	  --findings $(SHP_PNR_EQUIV)/in/ref.findings -o $(SHP_PNR_EQUIV)/in/ref.v -F $(SHP_RTL_LIST) $(MACRO_MODELS) \
	  >$(SHP_PNR_EQUIV)/ref.log 2>&1
	cp $(SHP_PNR_NETLIST) $(SHP_PNR_EQUIV)/in/synthesized.v
	cp $(SHP_PNR_RESULTS)/6_final.v $(SHP_PNR_EQUIV)/in/routed.v
	@status=0; \
	for netlist in synthesized routed; do \
	  sed -e "s|@NETLIST@|in/$$netlist.v|" -e "s|@LIBERTY@|$(PNR_EQUIV_LIBERTY)|" -e "s|@TOP@|jt_shp_top|" \
	    -e "s|^threads: .*|threads: $(PNR_THREADS)|" tools/equiv_job.yaml >$(SHP_PNR_EQUIV)/$$netlist.yaml; \
	  (cd $(SHP_PNR_EQUIV) && exec eqcheck --config $$netlist.yaml) >$(SHP_PNR_EQUIV)/$$netlist.log 2>&1; \
	  result=$$?; \
	  echo "$$netlist netlist: exit $$result, $$(grep -m1 'Verdict:' $(SHP_PNR_EQUIV)/$$netlist.log | sed 's/.*Verdict: //' | cut -c1-60)"; \
	  [ $$result -eq 0 ] || status=1; \
	done; \
	exit $$status

# The smoke test runs on the synthesized and on the routed netlist from unknown
# register and memory contents, and the shell checks the control outputs after
# reset. JT_NETLIST leaves out the testbench backdoor, which names RTL hierarchy.
pnr-shp-gates:
	rm -rf $(SHP_PNR_GATES)
	mkdir -p $(SHP_PNR_GATES)
	@status=0; \
	for netlist in synthesized routed; do \
	  case $$netlist in synthesized) source=$(SHP_PNR_NETLIST) ;; routed) source=$(SHP_PNR_RESULTS)/6_final.v ;; esac; \
	  mkdir -p $(SHP_PNR_GATES)/$$netlist; \
	  sed 's/^module jt_shp_top *(/module jt_shp_top_netlist(/' $$source >$(SHP_PNR_GATES)/$$netlist/jt_shp_top_netlist.v; \
	  log=$(SHP_PNR_GATES)/$$netlist/smoke.log; \
	  result=0; \
	  grep -q '^module jt_shp_top_netlist(' $(SHP_PNR_GATES)/$$netlist/jt_shp_top_netlist.v || result=1; \
	  (cd $(SHP_PNR_GATES)/$$netlist && exec poppy sim -DJT_NETLIST $(CURDIR)/rtl/shaper/jt_shp_pkg.sv \
	    $(CURDIR)/dv/gates/jt_shp_top_netlist_shell.sv jt_shp_top_netlist.v $(MACRO_MODELS:%=$(CURDIR)/%) \
	    $(ASAP7_CELL_MODELS) -F $(CURDIR)/$(SHP_TB_LIST) --top tb_shp $(addprefix -G,$(SHP_PNR_PARAMS)) \
	    $(addprefix -DJT_NETLIST_,$(SHP_PNR_PARAMS)) -nospecify --seed 1 +TEST=smoke) >$$log 2>&1 || result=1; \
	  grep -q '^\(ERROR\|FATAL\):' $$log && result=1; \
	  grep -q '^smoke: PASSED' $$log || result=1; \
	  grep -q '^netlist shell: control outputs known' $$log || result=1; \
	  if [ $$result -eq 0 ]; then \
	    echo "gate-level smoke test, $$netlist netlist: PASS"; \
	  else \
	    status=1; \
	    echo "gate-level smoke test, $$netlist netlist: FAIL"; \
	    tail -n 20 $$log; \
	  fi; \
	done; \
	exit $$status
