# Decode and filter unit bench: make -C dv/unit/filter
ROOT := $(abspath $(CURDIR)/../../..)
SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = abt_filter_tb
COCOTB_TEST_MODULES = test_filter
COCOTB_RANDOM_SEED ?= 20261220
export COCOTB_RANDOM_SEED

VERILOG_SOURCES = $(addprefix $(ROOT)/,$(shell grep -v '^\#' $(CURDIR)/sources.f)) $(CURDIR)/abt_filter_tb.sv
EXTRA_ARGS += --assert -Wno-fatal -Wno-DECLFILENAME -O2 --x-assign unique --x-initial unique
# Registers and RAM words without a reset start from random values of their own seed
RESET_SEED ?= $(COCOTB_RANDOM_SEED)
PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(RESET_SEED)

# Take cocotb from the project's virtual environment when it is not on the path
COCOTB_CONFIG := $(shell command -v cocotb-config 2>/dev/null || echo $(ROOT)/build/venv/bin/cocotb-config)
include $(shell $(COCOTB_CONFIG) --makefiles)/Makefile.sim
