# Unit bench of the addressing unit: make -C dv/unit/addr
SIM ?= verilator
TOPLEVEL_LANG ?= verilog
REPO := $(abspath ../../..)

VERILOG_SOURCES := \
	$(REPO)/rtl/abt_pkg.sv \
	$(REPO)/rtl/units/abt_addr_tables_pkg.sv \
	$(REPO)/rtl/units/abt_addr_pkg.sv \
	$(REPO)/rtl/if/abt_stream_if.sv \
	$(REPO)/rtl/lib/abt_skid.sv \
	$(REPO)/rtl/lib/abt_reg_copies.sv \
	$(REPO)/rtl/lib/abt_skid_wide.sv \
	$(REPO)/rtl/lib/abt_stage_reg.sv \
	$(REPO)/rtl/units/abt_addr_seq.sv \
	$(REPO)/rtl/units/abt_addr_coord.sv \
	$(REPO)/rtl/units/abt_addr_foot.sv \
	$(REPO)/rtl/units/abt_addr_split.sv \
	$(REPO)/rtl/units/abt_addr.sv \
	$(REPO)/rtl/chk/abt_addr_chk.sv \
	$(REPO)/rtl/chk/abt_reg_copies_chk.sv \
	$(REPO)/rtl/chk/abt_skid_wide_chk.sv \
	$(REPO)/syn/flat/abt_addr_flat.sv

COCOTB_TOPLEVEL := abt_addr_flat
COCOTB_TEST_MODULES := test_addr
COCOTB_RANDOM_SEED ?= 20261221
export COCOTB_RANDOM_SEED
EXTRA_ARGS += --assert -O2 --x-assign unique --x-initial unique
# Registers without a reset start from random values
RESET_SEED ?= $(COCOTB_RANDOM_SEED)
PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(RESET_SEED)
SIM_BUILD ?= $(REPO)/build/unit/addr
COCOTB_RESULTS_FILE ?= $(SIM_BUILD)/results.xml

# Take cocotb from the project's virtual environment when it is not on the path
COCOTB_CONFIG := $(shell command -v cocotb-config 2>/dev/null || echo $(REPO)/build/venv/bin/cocotb-config)
include $(shell $(COCOTB_CONFIG) --makefiles)/Makefile.sim
