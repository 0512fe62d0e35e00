# Start-up runs of a unit bench, included after the cocotb makefiles. The bench's start-up case
# runs once more from each seed in START_SEEDS, so every register without a reset starts from
# other random values, and each run is added to the bench's results file as a case of its own.
START_SEEDS ?= 1 2 3 4
START_RUNS = $(foreach seed,$(START_SEEDS),$(seed)=$(SIM_BUILD)/start_$(seed).xml)
# A coverage build writes each start-up run's counts to a file of its own
START_COVERAGE = $(if $(findstring --coverage,$(EXTRA_ARGS)),+verilator+coverage+file+$(SIM_BUILD)/coverage_start_$$seed.dat)

all: start_seeds

.PHONY: start_seeds
start_seeds: sim
	@for seed in $(START_SEEDS); do \
	  rm -f $(SIM_BUILD)/start_$$seed.xml; \
	  COCOTB_RESULTS_FILE=$(SIM_BUILD)/start_$$seed.xml COCOTB_TEST_FILTER='^$(COCOTB_TEST_MODULES)\.$(START_CASE)$$' \
	    $(COCOTB_ENV) $(SIM_BUILD)/Vtop $(SIM_ARGS) $(EXTRA_ARGS) $(START_COVERAGE) \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $(SIM_BUILD)/start_$$seed.log 2>&1; \
	done
	@$(PYTHON_BIN) $(ROOT)/dv/unit/start_seeds.py $(COCOTB_RESULTS_FILE) $(START_CASE) $(START_RUNS)
