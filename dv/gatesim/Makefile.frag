# make gatesim: gate-level simulation of the make synth netlist with the ASAP7
# cell models, in Icarus Verilog or with GATESIM_SIM=verilator; the whole block
# by default, a unit with GATESIM_TOP=abt_regs; not part of CI
GATESIM_TOP ?= abt_tmu
GATESIM_NETLIST ?= $(BUILD)/synth/$(GATESIM_TOP)/results/asap7/$(GATESIM_TOP)/base/1_2_yosys.v
GATESIM_BUILD ?= $(BUILD)/gatesim/$(GATESIM_TOP)
# Cycles of rst_n sampled low in the reset check, the specification's minimum
GATESIM_RESET_CYCLES ?= 1
GATESIM_SIM ?= icarus
# Random starts of the Verilator reset check, after the all-zero and all-one starts
GATESIM_SEEDS ?= 4
# keep or drop the cell models' specify blocks
GATESIM_SPECIFY ?= keep
# 1 replaces every cell instance by the gates of its model before simulation
GATESIM_INLINE ?= 0
GATESIM_INPUT = $(if $(filter 1,$(GATESIM_INLINE)),$(GATESIM_BUILD)/inline/$(GATESIM_TOP).v,$(GATESIM_NETLIST))
# Start state of every flop and RAM word in the cocotb test in Icarus, x or
# zero; the reset check always starts from X
GATESIM_START ?= $(or $(GATESIM_START_$(GATESIM_TOP)),x)
# From X the whole block stops in the descriptor cache's level sums, where
# synthesis merged the clear at start into the adder and Icarus cannot see
# the clear through the X of the old sum
GATESIM_START_abt_tmu = zero
# Seconds per reset-check step and for the whole cocotb test
GATESIM_TIMEOUT ?= 14400
# Address-space limit per reset-check step in GB, none when 0
GATESIM_MEMORY ?= 0
GATESIM_JOBS ?= 4
GATESIM_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# Tests run after the reset check. Unit benches run through test_gate_<unit>,
# which adds the X watch on the control outputs.
GATESIM_TEST_abt_tmu = --top abt_tmu --tests dv/gatesim --module test_gate_bilinear
# The parity test of the micro-TLB flips a bit of an internal register, which
# the netlist does not keep, so it stays with the RTL bench
GATESIM_TEST_abt_utlb = --top abt_utlb_flat --bench abt_utlb_tb \
  --rename xlate_req_=req_ xlate_rsp_=rsp_ \
  --tie cfg texel_inval_pending desc_inval_pending desc_inval_go \
  --tests dv/unit/utlb --module test_gate_utlb \
  --testcase hits_and_page_sizes hit_rate merged_walks eight_walks faults invalidate random_traffic
# The descriptor cache runs under its own bench top, which builds the
# configuration word. The tests that flip RAM or metadata bits stay on RTL.
# Cases named _idle_x hold the data inputs at X while their valid is low.
GATESIM_TEST_abt_dsc = --top abt_dsc_flat --bench abt_dsc_tb \
  --bench-sources rtl/abt_pkg.sv dv/unit/dsc/abt_dsc_tb.sv \
  --rename quad_in_=in_ quad_out_=out_ fault_out_=fault_ prefetch_=pf_ \
  --tests dv/unit/dsc --module test_gate_dsc \
  --testcase hits_and_fills invalidate overlapped_fetches hits_and_fills_idle_x invalidate_idle_x
GATESIM_TEST_abt_addr = --top abt_addr_flat --tests dv/unit/addr --module test_gate_addr \
  --testcase test_null_quads test_anisotropic_trilinear test_split test_throughput \
  test_null_quads_idle_x test_split_idle_x

.PHONY: gatesim

gatesim: $(VENV)
	@case "$(GATESIM_SIM)" in icarus|verilator) ;; *) echo "gatesim: GATESIM_SIM must be icarus or verilator"; exit 1;; esac
	@test -f $(GATESIM_NETLIST) || { echo "gatesim: missing netlist $(GATESIM_NETLIST) (make synth SYNTH_TOP=$(GATESIM_TOP))"; exit 1; }
	@test -n "$(filter-out %/empty.v,$(GATESIM_CELLS))" || { echo "gatesim: no ASAP7 cell models under $(FLOW_HOME)"; exit 1; }
	$(if $(filter 1,$(GATESIM_INLINE)),mkdir -p $(GATESIM_BUILD)/inline && python3 dv/gatesim/inline_cells.py \
	  --netlist $(GATESIM_NETLIST) --out $(GATESIM_INPUT) $(filter-out %/empty.v,$(GATESIM_CELLS)))
	python3 dv/gatesim/reset_check.py --netlist $(GATESIM_INPUT) --unit $(GATESIM_TOP) \
	  --build $(GATESIM_BUILD)/$(GATESIM_SIM)/reset --cells $(GATESIM_CELLS) --reset-cycles $(GATESIM_RESET_CYCLES) \
	  --simulator $(GATESIM_SIM) --seeds $(GATESIM_SEEDS) --specify $(GATESIM_SPECIFY) \
	  --timeout $(GATESIM_TIMEOUT) --memory $(GATESIM_MEMORY) --jobs $(GATESIM_JOBS)
	$(if $(GATESIM_TEST_$(GATESIM_TOP)),timeout -k 30 $(GATESIM_TIMEOUT) $(PYTHON) dv/gatesim/run_cocotb.py \
	  --netlist $(GATESIM_INPUT) --build $(GATESIM_BUILD)/$(GATESIM_SIM)/test --cells $(GATESIM_CELLS) \
	  --simulator $(GATESIM_SIM) --specify $(GATESIM_SPECIFY) \
	  $(if $(filter icarus,$(GATESIM_SIM)),--start $(GATESIM_START)) $(GATESIM_TEST_$(GATESIM_TOP)) || { status=$$?; \
	  test $$status -ne 124 || echo "gatesim: test timed out after $(GATESIM_TIMEOUT) s (GATESIM_TIMEOUT)"; \
	  exit $$status; })
