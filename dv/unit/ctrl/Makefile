# Front end, result return, fault manager and register bench: make -C dv/unit/ctrl
REPO := $(abspath $(CURDIR)/../../..)
SIM ?= verilator
TOPLEVEL_LANG = verilog
COCOTB_TOPLEVEL = abt_ctrl_tb
COCOTB_TEST_MODULES = test_fe,test_regs,test_retfault,test_guard
COCOTB_RANDOM_SEED ?= 20261220
export COCOTB_RANDOM_SEED

VERILOG_SOURCES = \
	$(REPO)/rtl/abt_pkg.sv \
	$(REPO)/rtl/lib/abt_secded_pkg.sv \
	$(REPO)/rtl/if/abt_stream_if.sv \
	$(REPO)/rtl/if/abt_warp_if.sv \
	$(REPO)/rtl/if/abt_ctrl_if.sv \
	$(REPO)/rtl/if/abt_prefetch_if.sv \
	$(REPO)/rtl/if/abt_faultq_if.sv \
	$(REPO)/rtl/lib/abt_secded_enc.sv \
	$(REPO)/rtl/lib/abt_secded_dec.sv \
	$(REPO)/rtl/lib/abt_ram_1p.sv \
	$(REPO)/rtl/lib/abt_ram_1r1w.sv \
	$(REPO)/rtl/lib/abt_fifo.sv \
	$(REPO)/rtl/lib/abt_skid.sv \
	$(REPO)/rtl/lib/abt_reg_copies.sv \
	$(REPO)/rtl/lib/abt_skid_wide.sv \
	$(REPO)/rtl/lib/abt_stage_reg.sv \
	$(REPO)/rtl/units/abt_fe_reqram.sv \
	$(REPO)/rtl/units/abt_fe.sv \
	$(REPO)/rtl/units/abt_regs.sv \
	$(REPO)/rtl/units/abt_ret.sv \
	$(REPO)/rtl/units/abt_fault.sv \
	$(REPO)/rtl/chk/abt_reset_seen.sv \
	$(REPO)/rtl/chk/abt_fe_chk.sv \
	$(REPO)/rtl/chk/abt_reg_copies_chk.sv \
	$(REPO)/rtl/chk/abt_skid_wide_chk.sv \
	$(REPO)/rtl/chk/abt_regs_chk.sv \
	$(REPO)/rtl/chk/abt_ret_chk.sv \
	$(REPO)/rtl/chk/abt_fault_chk.sv \
	$(REPO)/syn/flat/abt_fe_flat.sv \
	$(REPO)/syn/flat/abt_regs_flat.sv \
	$(REPO)/syn/flat/abt_ret_flat.sv \
	$(REPO)/syn/flat/abt_fault_flat.sv \
	$(CURDIR)/abt_ctrl_tb.sv

EXTRA_ARGS += --assert -Wno-fatal -Wno-DECLFILENAME -O2 --public-flat-rw --x-assign unique --x-initial unique
# Registers and RAM words without a reset start from random values of their own seed
RESET_SEED ?= $(COCOTB_RANDOM_SEED)
PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(RESET_SEED)
# A change of options here rebuilds the model
CUSTOM_COMPILE_DEPS += $(CURDIR)/Makefile
SIM_BUILD ?= $(REPO)/build/unit/ctrl

COCOTB_CONFIG := $(shell command -v cocotb-config 2>/dev/null || echo $(REPO)/build/venv/bin/cocotb-config)
include $(shell $(COCOTB_CONFIG) --makefiles)/Makefile.sim
