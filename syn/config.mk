# OpenROAD flow configuration for Abbeyleix-TMU on ASAP7
# SYNTH_TOP picks the block or one unit; a unit with interface ports is read
# through its flat-port shell in syn/flat of the sources being synthesized.
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ABT_ROOT := $(abspath $(SYN_DIR)/..)

# Sources come from the working tree unless SYNTH_SRC names another copy of it
export SYNTH_TOP ?= abt_tmu
export SYNTH_SRC ?= $(ABT_ROOT)
SYNTH_WRAPPER := $(wildcard $(SYNTH_SRC)/syn/flat/$(SYNTH_TOP)_flat.sv)

export PLATFORM = asap7
export DESIGN_NAME = $(if $(SYNTH_WRAPPER),$(SYNTH_TOP)_flat,$(SYNTH_TOP))
export DESIGN_NICKNAME = $(SYNTH_TOP)

export VERILOG_FILES = $(addprefix $(SYNTH_SRC)/,$(shell cat $(SYNTH_SRC)/rtl/abt_tmu.f)) \
  $(SYNTH_SRC)/rtl/lib/abt_macro_1p.sv \
  $(SYNTH_SRC)/rtl/lib/abt_macro_1r1w.sv \
  $(SYNTH_WRAPPER)
export VERILOG_DEFINES = -D ABT_ASAP7_MACROS
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
# Resource sharing is left out because its SAT search did not finish on the
# filter within 40 minutes
export SYNTH_ARGS ?= -noabc -noshare
export ADDER_MAP_FILE :=
export SYNTH_MEMORY_MAX_BITS ?= 4096

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind abt_macro_1p and abt_macro_1r1w
ABT_MACROS = fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(ABT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ABT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
# abt_miss_route carries the 512-bit R data in and out, 1,641 pins in all. The
# pin placer keeps two M4 or M5 tracks (96 nm) between pins, so its die needs
# at least 79 um of width and height together, while 40% utilization gives
# this small module a die of about 22 um a side. Its die is set by its pins
# instead, at 60 um a side, which leaves a third of the pin places free.
LAYOUT_DIE_abt_miss_route = 0 0 60 60
LAYOUT_CORE_abt_miss_route = 2 2 58 58
# The same rule sets the dies of three more tops with wide ports. The read and
# check stages of the data store have 3,725 pins and need 179 um of width and
# height together, the pass sequencer 2,368 pins and 114 um, and the head check
# 1,508 pins and 72 um, where 40% would give them about 66, 102 and 45 um.
LAYOUT_DIE_abt_data_check = 0 0 135 135
LAYOUT_CORE_abt_data_check = 2 2 133 133
LAYOUT_DIE_abt_addr_seq = 0 0 90 90
LAYOUT_CORE_abt_addr_seq = 2 2 88 88
LAYOUT_DIE_abt_data_head = 0 0 60 60
LAYOUT_CORE_abt_data_head = 2 2 58 58
# The line state updates and the layer select would get dies under 10 um a
# side at 40%, so they get 20 um, about the size of the smallest layout so far
# (abt_dsc_prefetch).
LAYOUT_DIE_abt_miss_update = 0 0 20 20
LAYOUT_CORE_abt_miss_update = 2 2 18 18
LAYOUT_DIE_abt_cube_layer = 0 0 20 20
LAYOUT_CORE_abt_cube_layer = 2 2 18 18
ifneq ($(LAYOUT_DIE_$(SYNTH_TOP)),)
export DIE_AREA = $(LAYOUT_DIE_$(SYNTH_TOP))
export CORE_AREA = $(LAYOUT_CORE_$(SYNTH_TOP))
else
export CORE_UTILIZATION = $(or $(LAYOUT_UTILIZATION_$(SYNTH_TOP)),40)
endif
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.5
export MACRO_PLACE_HALO = $(or $(LAYOUT_HALO_$(SYNTH_TOP)),2 2)

# Tops made mostly of RAM macros
# The first attempt at abt_fpfifo failed detailed placement (DPL-0036). Its 52
# register files have every pin on one long edge, and with 2 um halos the macro
# placer set them 4 um apart. The rows were cut away between them, so the
# macros formed three blocks of 10 to 22, each 70 um or more across, with no
# usable placement site inside. Repair then put 68 buffers on macro pin nets
# inside one of them, 46 to 58 um from the nearest row that can take a buffer,
# while the detailed placer looks only 27 um away (500 sites, 100 rows). A 4 um
# halo keeps 8 um between macros, with 4 um of rows in the middle next to the
# pins. The halo is a soft blockage, which keeps the global placer out and
# leaves those rows to the buffers of repair. At 40% utilization the larger
# halos would take 84% of the core, so these tops get 25% and the halos take
# about half of it.
LAYOUT_HALO_abt_fpfifo = 4 4
LAYOUT_UTILIZATION_abt_fpfifo = 25
# The data store holds 48 of the same register files and is laid out as one of
# its eight banks, whose 6 register files (two rows of three) take the same
# halo and utilization. Its macros and halos then cover about half of the core,
# as in abt_fpfifo.
LAYOUT_HALO_abt_data_bank = 4 4
LAYOUT_UTILIZATION_abt_data_bank = 25
# The request RAM's 12 RAMs of 256 x 256 bits have their 523 pins on one edge
# too. With 4 um halos they took about half of the core at 40%, on a die of
# 305 um, where the clock reached the input flops so late that hold repair
# stopped at its cap with -316.7 ps left. At 60% the die is 250 um and the
# hold left at the cap was -124.7 ps, the better of the two attempts.
LAYOUT_HALO_abt_fe_reqram = 4 4
LAYOUT_UTILIZATION_abt_fe_reqram = 60

# Layout
# Setup repair works through every failing endpoint, not the flow's default
# share of them, because a layout passes only without a negative slack
export TNS_END_PERCENT = 100

# Repair after clock tree synthesis runs from our own script, which lifts the
# flow's cap on hold buffers to 100% of the instances unless a top sets its own
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(SYN_DIR)/pnr_cts_repair.tcl
export HOLD_SLACK_MARGIN ?= 5
# A top can set a lower cap as LAYOUT_HOLD_BUFFERS_<top>. The flow's
# repair_timing refuses a cap above 100% of the instances (STA-0576), so the
# 200% that the read and check stages needed could not be set here.
export LAYOUT_HOLD_BUFFER_PERCENT = $(or $(LAYOUT_HOLD_BUFFERS_$(SYNTH_TOP)),100)

# Reduced layout sizes, set on real parameters of the top's RTL. They apply to
# make pnr only, so make synth always reads the full size.
LAYOUT_PARAMS_abt_dsc_meta = ENTRIES 16
LAYOUT_PARAMS_abt_dsc_fetch = FETCHES 8
ifneq ($(LAYOUT_PARAMS_$(LAYOUT_TOP)),)
export VERILOG_TOP_PARAMS = $(LAYOUT_PARAMS_$(LAYOUT_TOP))
endif
