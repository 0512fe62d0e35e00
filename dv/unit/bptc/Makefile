# BC7 and BC6H texel decoder bench: make -C dv/unit/bptc
ROOT := $(abspath $(CURDIR)/../../..)
SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = abt_bptc_tb
COCOTB_TEST_MODULES = test_bc7_decode,test_bc6h_decode,test_bptc_models
COCOTB_RANDOM_SEED ?= 20261220
export COCOTB_RANDOM_SEED

VERILOG_SOURCES = $(addprefix $(ROOT)/,$(shell grep -v '^\#' $(CURDIR)/sources.f)) $(CURDIR)/abt_bptc_tb.sv
EXTRA_ARGS += --assert -Wno-fatal -Wno-DECLFILENAME -O2 --x-assign unique --x-initial unique
# The decoder registers have no reset and start from random values
RESET_SEED ?= $(COCOTB_RANDOM_SEED)
PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(RESET_SEED)

# The tests take the models and block builders from the testbench folder
export PYTHONPATH := $(CURDIR):$(ROOT)/dv/tb$(if $(PYTHONPATH),:$(PYTHONPATH))

# Take cocotb from the project's virtual environment when it is not on the path
COCOTB_CONFIG := $(shell command -v cocotb-config 2>/dev/null || echo $(ROOT)/build/venv/bin/cocotb-config)
include $(shell $(COCOTB_CONFIG) --makefiles)/Makefile.sim
