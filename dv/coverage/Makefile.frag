# Line and branch coverage of the RTL over the unit benches and the top-level tests
COVERAGE_BUILD ?= $(BUILD)/coverage
# Parallel simulations, the runner's default when empty
COVERAGE_JOBS ?=

.PHONY: coverage

# One run of the suite with coverage builds. The target fails on a failing test, a missing
# figure, a figure below its target, a missed cover point or a design file that has no line
# point and no exclusion, after the report has been printed. The test count is printed again
# as the last line, so that CI can read it.
coverage: $(VENV)
	@start=$$(date +%s); mkdir -p $(COVERAGE_BUILD); \
	$(PYTHON) dv/run.py --build $(COVERAGE_BUILD) --coverage $(if $(COVERAGE_JOBS),--jobs $(COVERAGE_JOBS)) \
		| tee $(COVERAGE_BUILD)/tests.log; tests=$${PIPESTATUS[0]}; \
	find $(COVERAGE_BUILD) -name coverage.dat -size +0 | sort > $(COVERAGE_BUILD)/coverage_files.txt; \
	echo "merging $$(wc -l < $(COVERAGE_BUILD)/coverage_files.txt) coverage files"; \
	rm -f $(COVERAGE_BUILD)/merged.dat; \
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $$(cat $(COVERAGE_BUILD)/coverage_files.txt); merged=$$?; \
	$(PYTHON) dv/coverage/report.py --data $(COVERAGE_BUILD)/merged.dat --points $(COVERAGE_BUILD)/top/run \
		--output $(COVERAGE_BUILD)/report.txt; report=$$?; \
	echo "full report in $(COVERAGE_BUILD)/report.txt, coverage run took $$(( $$(date +%s) - start )) s"; \
	grep -E '^[0-9]+ passed, [0-9]+ failed' $(COVERAGE_BUILD)/tests.log | tail -1 || echo "0 passed, 1 failed"; \
	test $$tests -eq 0 -a $$merged -eq 0 -a $$report -eq 0
