# Miss table and fill engine unit bench: make -C dv/unit/miss
ROOT := $(abspath $(CURDIR)/../../..)
SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = abt_miss_tb
COCOTB_TEST_MODULES = test_miss
COCOTB_RANDOM_SEED ?= 20261220
export COCOTB_RANDOM_SEED

VERILOG_SOURCES = $(addprefix $(ROOT)/,$(shell grep -v '^\#' $(CURDIR)/sources.f)) $(CURDIR)/abt_miss_tb.sv
EXTRA_ARGS += --assert -Wno-fatal -Wno-DECLFILENAME -O2 --public-flat-rw --x-assign unique --x-initial unique
# Registers without a reset start from random values
PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(COCOTB_RANDOM_SEED)
START_CASE = random_start

# Take cocotb from the project's virtual environment when it is not on the path
COCOTB_CONFIG := $(shell command -v cocotb-config 2>/dev/null || echo $(ROOT)/build/venv/bin/cocotb-config)
include $(shell $(COCOTB_CONFIG) --makefiles)/Makefile.sim
include $(ROOT)/dv/unit/start_seeds.mk
