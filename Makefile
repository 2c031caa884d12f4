SHELL := /bin/bash

LANES ?= 64
PNR_LANES ?= 16
JOBS ?= $(shell nproc)
BUILD ?= build
UNIT_SEEDS ?= 1 2 3
TEST_TIMEOUT ?= 600
COVERAGE ?= 0

export UNIT_SEEDS TEST_TIMEOUT COVERAGE

include tools/tools.mk

.PHONY: ci ci-tools filelists lint test test-unit test-top elab synth accuracy cases pnr clean

ci:
	@status=0; \
	$(MAKE) --no-print-directory lint || status=1; \
	$(MAKE) --no-print-directory test || status=1; \
	$(MAKE) --no-print-directory elab || status=1; \
	exit $$status

ci-tools:
	@echo $(CI_TOOLS)

# packages first, lpw_pkg ahead of those that import it, and the top last
RTL_PACKAGES = rtl/lpw_pkg.sv $(filter-out rtl/lpw_pkg.sv,$(sort $(wildcard rtl/lpw_*_pkg.sv)))
RTL_MODULES = $(filter-out $(RTL_PACKAGES) rtl/lpw_top.sv,$(sort $(wildcard rtl/lpw_*.sv))) rtl/lpw_top.sv

filelists:
	@printf '%s\n' $(RTL_PACKAGES) $(RTL_MODULES) > rtl/lpw.f
	@printf '%s\n' '-f rtl/lpw.f' $(MACRO_MODELS) > rtl/lpw_sim.f

lint:
	@mkdir -p $(BUILD)/lint
	@failed=0; \
	for file in $(RTL_PACKAGES) $(RTL_MODULES); do \
	  grep -qx "$$file" rtl/lpw.f || { echo "lint: $$file is not in rtl/lpw.f"; failed=1; }; \
	done; \
	for file in $(MACRO_MODELS); do \
	  grep -qx "$$file" rtl/lpw_sim.f || { echo "lint: $$file is not in rtl/lpw_sim.f"; failed=1; }; \
	done; \
	for lanes in $(LANES) $(PNR_LANES); do \
	  if $(call LINT_VERILATOR,$$lanes) > $(BUILD)/lint/verilator_$$lanes.log 2>&1; then \
	    echo "lint verilator LANES=$$lanes: pass"; \
	  else \
	    echo "lint verilator LANES=$$lanes: fail"; grep -E '^%(Warning|Error)' $(BUILD)/lint/verilator_$$lanes.log; failed=1; \
	  fi; \
	  if $(call LINT_SLANG,$$lanes) > $(BUILD)/lint/slang_$$lanes.log 2>&1; then \
	    echo "lint slang LANES=$$lanes: pass"; \
	  else \
	    echo "lint slang LANES=$$lanes: fail"; grep -E 'error|warning' $(BUILD)/lint/slang_$$lanes.log; failed=1; \
	  fi; \
	done; \
	exit $$failed

test:
	@$(call RUN_TESTS,all)

test-unit:
	@$(call RUN_TESTS,unit)

test-top:
	@$(call RUN_TESTS,top)

elab:
	@mkdir -p $(BUILD)/elab
	@if $(ELAB) > $(BUILD)/elab/elab.log 2>&1 && ! grep -qE '^(ERROR|Warning: \[LINT-)' $(BUILD)/elab/elab.log; then \
	  echo "elab LANES=$(LANES): pass"; \
	else \
	  cat $(BUILD)/elab/elab.log; echo "elab LANES=$(LANES): fail"; exit 1; \
	fi

synth:
	$(call SYNTHESIS,$(LANES),$(BUILD)/synth)
	@cat $(BUILD)/synth/summary.txt
	@grep -qE '^worst_setup_slack_ps -?[0-9]' $(BUILD)/synth/summary.txt || { echo "no timed path"; exit 1; }

accuracy:
	python3 dv/model/accuracy.py

cases:
	python3 dv/model/write_cases.py

pnr:
	$(call SYNTHESIS,$(PNR_LANES),$(BUILD)/pnr/synth)
	@mkdir -p $(PNR_RESULTS)
	cp $(BUILD)/pnr/synth/lpw_top.v $(PNR_RESULTS)/1_2_yosys.v
	cp syn/constraints.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW) finish
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_report.tcl) RUN_LOG_NAME_STEM=lpw_report > $(BUILD)/pnr/report.log 2>&1
	@grep -E '^(route|drc|setup|hold|unrouted)' $(BUILD)/pnr/report.log | tee $(BUILD)/pnr/summary.txt
	@grep -q '^drc_violations 0$$' $(BUILD)/pnr/summary.txt && grep -q '^unrouted_nets 0$$' $(BUILD)/pnr/summary.txt && \
	  test $$(grep -cE '^(setup|hold)_slack_ps_[A-Z]+ [0-9.]+$$' $(BUILD)/pnr/summary.txt) -eq 4

clean:
	rm -rf $(BUILD)
