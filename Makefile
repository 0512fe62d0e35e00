# Abbeyleix-TMU build targets
SHELL := /bin/bash
BUILD ?= build
PYTHON ?= $(BUILD)/venv/bin/python
RTL_F := rtl/abt_tmu.f
CHK_F := rtl/chk.f
TOP := abt_tmu
VERILATOR_LINT := verilator --lint-only -Wall -Wno-DECLFILENAME --top-module $(TOP)
# Generated table packages are left as their generators write them
FORMATTED = $(shell grep -L '^// Generated' $$(cat $(RTL_F) $(CHK_F)))

.PHONY: all lint elab test model venv clean format

all: lint elab test

venv: $(PYTHON)

$(PYTHON): dv/requirements.txt
	python3.11 -m venv $(BUILD)/venv
	$(BUILD)/venv/bin/pip install -q -r dv/requirements.txt
	touch $@

lint:
	@for file in $(FORMATTED); do verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "not formatted: $$file (make format)"; exit 1; }; done
	$(VERILATOR_LINT) -f $(RTL_F)
	$(VERILATOR_LINT) --assert -f $(RTL_F) -f $(CHK_F)
	slang -q --top $(TOP) -f $(RTL_F)
	slang -q --top $(TOP) -f $(RTL_F) -f $(CHK_F)

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

test: $(PYTHON)
	$(PYTHON) dv/run.py --build $(BUILD)/sim

model:
	$(MAKE) -f model/Makefile.frag model

format:
	verible-verilog-format --inplace $(FORMATTED)

clean:
	rm -rf $(BUILD)

include dv/mutants/Makefile.frag
-include syn/Makefile.frag
-include syn/Makefile.pnr.frag
-include dv/gatesim/Makefile.frag
-include formal/Makefile.frag
-include dv/coverage/Makefile.frag
