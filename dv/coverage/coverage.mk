COVERAGE_DIR = $(BUILD)/coverage

.PHONY: coverage

# every unit and top-level test of the four blocks under Verilator, then each block's merge and checks
coverage:
	@mkdir -p $(COVERAGE_DIR)
	@status=0; \
	COVERAGE=1 TEST_BLOCKS="lpw pvf jet tau" JOBS=$(JOBS) tools/run_tests.sh verilator all $(COVERAGE_DIR)/run \
	  > $(COVERAGE_DIR)/tests.log 2>&1 || status=1; \
	grep -vE '^pass ' $(COVERAGE_DIR)/tests.log; \
	echo "coverage of lpw_top"; \
	python3 dv/coverage/summarize.py --run $(COVERAGE_DIR)/run --out $(COVERAGE_DIR)/lpw \
	  --filelist rtl/lpw.f --left-out rtl/lpw_tables_pkg.sv --tests 'tb_(?!pvf_|jet_|tau_)\w+' --top tb_top \
	  --plan doc/verification.rst || status=1; \
	echo "coverage of lpw_pvf_top"; \
	python3 dv/coverage/summarize.py --run $(COVERAGE_DIR)/run --out $(COVERAGE_DIR)/pvf \
	  --filelist rtl/lpw_pvf.f --tests 'tb_pvf_\w+' --top tb_pvf_top \
	  --plan doc/pvf_verification.rst || status=1; \
	echo "coverage of lpw_jet_top"; \
	python3 dv/coverage/summarize.py --run $(COVERAGE_DIR)/run --out $(COVERAGE_DIR)/jet \
	  --filelist rtl/lpw_jet.f --tests 'tb_jet_\w+' --top tb_jet_top \
	  --plan doc/jet_verification.rst || status=1; \
	echo "coverage of lpw_tau_top"; \
	python3 dv/coverage/summarize.py --run $(COVERAGE_DIR)/run --out $(COVERAGE_DIR)/tau \
	  --filelist rtl/lpw_tau.f --tests 'tb_tau_\w+' --top tb_tau_top \
	  --plan doc/tau_verification.rst || status=1; \
	exit $$status
