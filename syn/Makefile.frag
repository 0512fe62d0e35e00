# make synth: ASAP7 synthesis and pre-placement timing of the block or of one
# unit (SYNTH_TOP=abt_filter); not part of CI
FLOW_HOME ?= /opt/orfs/flow
SYNTH_TOP ?= abt_tmu
SYNTH_SRC ?= $(CURDIR)
SYNTH_WORK ?= $(CURDIR)/$(BUILD)/synth/$(SYNTH_TOP)
NUM_CORES ?= 2
SYNTH_FLOW = env TMPDIR=/tmp NUM_CORES=$(NUM_CORES) $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(SYNTH_WORK) SYNTH_TOP=$(SYNTH_TOP) SYNTH_SRC=$(SYNTH_SRC)

.PHONY: synth

synth:
	@test -d $(FLOW_HOME) || { echo "no OpenROAD flow at $(FLOW_HOME)"; exit 1; }
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=1_4_timing
	python3 syn/synth_report.py $(SYNTH_WORK)/reports/asap7/$(SYNTH_TOP)/base
