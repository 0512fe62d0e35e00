# Abbeyleix-TMU build targets
SHELL := /bin/bash
BUILD ?= build
PYTHON ?= $(BUILD)/venv/bin/python
VENV := $(BUILD)/venv/installed
RTL_F := rtl/abt_tmu.f
CHK_F := rtl/chk.f
TOP := abt_tmu
VERILATOR_LINT := verilator --lint-only -Wall -Wno-DECLFILENAME --top-module $(TOP)
# Generated table packages are left as their generators write them
FORMATTED = $(shell grep -L '^// Generated' $$(cat $(RTL_F) $(CHK_F)))

# Verilator's C++ compiles go through ccache when it is installed, with the
# cache in the build folder. The mutant copies and the benches then share the
# objects that do not change between them, such as the runtime library.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
# Verilator builds with precompiled headers, which ccache takes only with these
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
# A miss then costs no extra preprocessor run, and the cache lives for one build folder
export CCACHE_DEPEND ?= 1
export CCACHE_NOCOMPRESS ?= 1
endif

.PHONY: all lint elab test model venv clean format

all: lint elab test

venv: $(VENV)

# A stamp of its own, because touching the interpreter would follow its link
$(VENV): dv/requirements.txt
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

test: $(VENV)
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
