# command lines of the simulator, synthesis, the router, equivalence and lint

TOOLS_DIR := tools

# default simulator
SIM ?= poppy

# ASAP7 platform of OpenROAD-flow-scripts, slow corner, regular Vt
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
ASAP7_SLOW_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# RAM macros are the models in rtl/macros named after a platform macro
MACRO_MODELS = $(sort $(wildcard rtl/macros/*.sv rtl/macros/*.v))
MACRO_NAMES = $(basename $(notdir $(MACRO_MODELS)))
MACRO_LIBS = $(MACRO_NAMES:%=$(ASAP7_LIB_DIR)/%.lib)

# lint, one build of $(1) lanes
LINT_VERILATOR = verilator --lint-only -Wall --top-module lpw_top -GLANES=$(1) lint/verilator.vlt -f rtl/lpw_sim.f
LINT_SLANG = slang --quiet --top lpw_top -G LANES=$(1) -Werror --error-limit 0 -f rtl/lpw_sim.f

# lint of the primary-vertex finder, one build of $(1) tracks and $(2) bins
LINT_PVF_VERILATOR = verilator --lint-only -Wall --top-module lpw_pvf_top -GTRACKS=$(1) -GBINS=$(2) \
  lint/verilator.vlt -f rtl/lpw_pvf.f
LINT_PVF_SLANG = slang --quiet --top lpw_pvf_top -G TRACKS=$(1) -G BINS=$(2) -Werror --error-limit 0 -f rtl/lpw_pvf.f

# lint of the jet finder, one build of $(1) candidates and $(2) jets
LINT_JET_VERILATOR = verilator --lint-only -Wall --top-module lpw_jet_top -GCANDIDATES=$(1) -GJETS=$(2) \
  lint/verilator.vlt -f rtl/lpw_jet.f
LINT_JET_SLANG = slang --quiet --top lpw_jet_top -G CANDIDATES=$(1) -G JETS=$(2) -Werror --error-limit 0 \
  -f rtl/lpw_jet.f

# lint of the tau and isolation engine, one build of $(1) particles and lists of $(2) entries
LINT_TAU_VERILATOR = verilator --lint-only -Wall --top-module lpw_tau_top -GPARTICLES=$(1) -GLIST=$(2) \
  lint/verilator.vlt -f rtl/lpw_tau.f
LINT_TAU_SLANG = slang --quiet --top lpw_tau_top -G PARTICLES=$(1) -G LIST=$(2) -Werror --error-limit 0 \
  -f rtl/lpw_tau.f

# formatter, with failsafe_success off so that a file it cannot parse fails instead of passing unchanged
FORMAT = verible-verilog-format --flagfile=lint/verible_format.flags --failsafe_success=false

# elaboration check of the product build
ELAB = gatesyn lint --top lpw_top -G LANES=$(LANES) --rules chip --no-latches --portable \
  $(foreach model,$(MACRO_MODELS),--ours $(model)) -f rtl/lpw.f

# simulation of every test, $(1) the scope (all, unit or top)
RUN_TESTS = SIM=$(SIM) JOBS=$(JOBS) tools/run_tests.sh $(SIM) $(1) $(BUILD)/test/$(SIM)

# elaboration check of the primary-vertex finder's product build
ELAB_PVF = gatesyn lint --top lpw_pvf_top --rules chip --no-latches --portable -f rtl/lpw_pvf.f

# elaboration check of the jet finder's product build
ELAB_JET = gatesyn lint --top lpw_jet_top --rules chip --no-latches --portable -f rtl/lpw_jet.f

# elaboration check of the tau and isolation engine's product build
ELAB_TAU = gatesyn lint --top lpw_tau_top --rules chip --no-latches --portable -f rtl/lpw_tau.f

RTL_LIST ?= rtl/lpw.f

# synthesis of top $(1) with the parameters $(2) (NAME=VALUE words) from file list $(3) into
# folder $(4), reports and summary.txt there, and the inner stages for the equivalence check
# into folder $(5) if given
define SYNTHESIS_OF
	@test -n "$(FLOW_HOME)" -a -d "$(ASAP7_DIR)" || { echo "FLOW_HOME must name OpenROAD-flow-scripts' flow folder"; exit 1; }
	@for lib in $(MACRO_LIBS); do test -f $$lib || { echo "no Liberty file $$lib for macro model"; exit 1; }; done
	@rm -rf $(4)
	@mkdir -p $(4)
	set -o pipefail; SYN_TOP=$(1) SYN_PARAMETERS="$(2)" SYN_FILELIST=$(3) SYN_SDC="syn/constraints.sdc" \
	  SYN_OUT=$(4) SYN_STAGES=$(5) SYN_LIBS="$(ASAP7_SLOW_LIBS) $(MACRO_LIBS)" SYN_DONT_USE="$(ASAP7_DONT_USE)" \
	  SYN_RESETS="rst_n presetn" SYN_THREADS=$(JOBS) SYN_PERIOD_PS=1739 SYN_EFFORT=$(SYN_EFFORT) SYN_AIM=$(SYN_AIM) \
	  gatesyn tools/synth.tcl 2>&1 | tee $(4)/synth.log
	@if grep -q 'SDC-002' $(4)/synth.log; then echo "constraint not applied:"; grep 'SDC-002' $(4)/synth.log; exit 1; fi
	@awk '/^cells [0-9]+$$/ { print "cells " $$2 } /^registers [0-9]+$$/ { print "registers " $$2 } \
	  /^area [0-9.]+$$/ { print "area_um2 " $$2 }' $(4)/synth.log >> $(4)/summary.txt
	@grep -q '^cells ' $(4)/summary.txt || { echo "no cell count in $(4)/synth.log"; exit 1; }
	@awk '/^== paths$$/ { on = 1; next } /^== end$$/ { on = 0 } on' $(4)/synth.log > $(4)/paths.rpt
	@awk '/^== cells$$/ { on = 1; next } /^== end$$/ { on = 0 } on' $(4)/synth.log > $(4)/cells.rpt
	@awk '/^== crossings$$/ { on = 1; next } /^== end$$/ { on = 0 } on' $(4)/synth.log > $(4)/crossings.rpt
	@awk '/^-- [a-z]+ to [a-z]+$$/ { pair = $$2 "_" $$4; order[++pairs] = pair; next } \
	  /^Endpoint .*, slack -?[0-9.]+, from / { split($$0, field, "slack "); slack = field[2] + 0; \
	    if (!(pair in worst) || slack < worst[pair]) worst[pair] = slack } \
	  END { for (i = 1; i <= pairs; i++) { if (!(order[i] in worst)) exit 1; \
	    printf "crossing_slack_ps_%s %.1f\n", order[i], worst[order[i]] } if (pairs != 2) exit 1 }' \
	  $(4)/crossings.rpt >> $(4)/summary.txt || { echo "no path between the clocks timed"; exit 1; }
endef

# the released block at $(1) lanes into folder $(2), stages into folder $(3) if given
SYNTHESIS = $(call SYNTHESIS_OF,lpw_top,LANES=$(1),$(RTL_LIST),$(2),$(3))
SYN_EFFORT ?= medium
# gatesyn builds each stage to just meet its own layout estimate, which leaves
# report_checks short on long adders; aiming at 90% of the period keeps a margin
SYN_AIM ?= 0.9

# layout through OpenROAD-flow-scripts with the router as its OpenROAD, of design $(2)
# in folder $(1) from flow config $(3)
PNR_RESULTS_OF = $(abspath $(1))/results/asap7/$(2)/base
PNR_FLOW_OF = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(3)) \
  WORK_HOME=$(abspath $(1)) OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(JOBS) \
  SYNTH_NETLIST_FILES=$(call PNR_RESULTS_OF,$(1),$(2))/1_2_yosys.v \
  -o $(call PNR_RESULTS_OF,$(1),$(2))/1_2_yosys.v -o $(call PNR_RESULTS_OF,$(1),$(2))/1_2_yosys.sdc

# the released block
PNR_WORK = $(abspath $(BUILD)/pnr)
PNR_RESULTS = $(call PNR_RESULTS_OF,$(PNR_WORK),lpw_top)
PNR_FLOW = $(call PNR_FLOW_OF,$(PNR_WORK),lpw_top,syn/config.mk)

# equivalence of the routed netlist $(4) with top $(1) of file list $(3) at the parameters $(2),
# guided by the synthesis stages $(5), in folder $(6)
EQUIV_BUDGET_S ?= 3600
EQUIV_OF = TOP=$(1) PARAMETERS="$(2)" FILELIST=$(3) LIBS="$(ASAP7_SLOW_LIBS) $(MACRO_LIBS)" \
  CLOCKS="clk pclk" EQUIV_BUDGET_S=$(EQUIV_BUDGET_S) EQUIV_THREADS=$(JOBS) tools/equiv.sh $(4) $(5) $(6)

# the released block at $(PNR_LANES) lanes, netlist $(1), stages $(2), folder $(3)
EQUIV = $(call EQUIV_OF,lpw_top,LANES=$(PNR_LANES),$(RTL_LIST),$(1),$(2),$(3))

# gate-level simulation from unknown values with the platform's cell models, of netlist $(3)
# with top $(1) beside the packages and models $(2), testbench top $(4), folder $(5),
# and $(6) file lists, defines and plusargs
ASAP7_CELL_MODELS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*_RVT_*.v)) $(ASAP7_DIR)/verilog/stdcell/empty.v
NETLIST_SIM_OF = NETLIST_TOP=$(1) CELL_MODELS="$(ASAP7_CELL_MODELS)" SOURCES="$(2)" \
  tools/netlist_sim.sh $(4) $(3) $(5) --seed $(NETLIST_SEED) $(6)

# the released block, $(1) the testbench top, $(2) the netlist, $(3) the folder, $(4) the rest
NETLIST_SIM = $(call NETLIST_SIM_OF,lpw_top,$(RTL_PACKAGES) $(MACRO_MODELS),$(2),$(1),$(3),$(4))

# programs that CI needs on PATH
CI_TOOLS = verilator verilator_coverage slang gatesyn poppy yosys eqy sby verible-verilog-format

# one top-level replay of make accuracy, with {case}, {seed} and {beats} filled in by
# dv/model/accuracy.py and the consumer always ready
ACCURACY_SIM = poppy sim -f rtl/lpw_sim.f -f dv/tb/tb.f --top tb_top --seed {seed} \
  --two-state=random:{seed} --two-state-module lpw_top \
  +case={case} +seed={seed} +ready=always +beats={beats}

# one top-level replay of make jet-accuracy, filled in by dv/model/lpw_jet_accuracy.py
JET_ACCURACY_SIM = poppy sim -f rtl/lpw_jet.f -f dv/jet/tb.f --top tb_jet_top --seed {seed} \
  --two-state=random:{seed} --two-state-module lpw_jet_top \
  +case={case} +seed={seed} +ready=always +beats={beats}

# one top-level replay of make tau-accuracy, filled in by dv/model/lpw_tau_accuracy.py
TAU_ACCURACY_SIM = poppy sim -f rtl/lpw_tau.f -f dv/tau/tb.f --top tb_tau_top --seed {seed} \
  --two-state=random:{seed} --two-state-module lpw_tau_top \
  +case={case} +seed={seed} +ready=always +beats={beats}
