COVERAGE_DIR = $(BUILD)/coverage

.PHONY: coverage

# every unit and top-level test under Verilator, then the merge and the checks
coverage:
	@mkdir -p $(COVERAGE_DIR)
	@status=0; \
	COVERAGE=1 TEST_BLOCKS=lpw JOBS=$(JOBS) tools/run_tests.sh verilator all $(COVERAGE_DIR)/run \
	  > $(COVERAGE_DIR)/tests.log 2>&1 || status=1; \
	grep -vE '^pass ' $(COVERAGE_DIR)/tests.log; \
	python3 dv/coverage/summarize.py --run $(COVERAGE_DIR)/run --out $(COVERAGE_DIR) || status=1; \
	exit $$status
