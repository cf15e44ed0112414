# OpenROAD flow settings for btm_dfe and its units on ASAP7
export PLATFORM = asap7
export DESIGN_NAME ?= btm_dfe
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -D BTM_ASAP7
# the macros are black boxes taken from their Liberty files, so their Verilog models are not read
export VERILOG_FILES = $(shell sed -e 's/\#.*//' -e '/^ *$$/d' -e 's|^|$(BTM_ROOT)/|' $(BTM_ROOT)/rtl/btm_dfe.f)
export SDC_FILE = $(BTM_ROOT)/syn/constraint.sdc
export ABC_CLOCK_PERIOD_IN_PS = 2441
# the test unit's sine table (512 x 61 bits) is read as a ROM and mapped to logic; every RAM over
# 4,096 bits is a macro through the RAM wrapper, so only constant tables pass this limit
export SYNTH_MEMORY_MAX_BITS = 32768

# layout sizes of the units too large to route here at full size; the others use their defaults
BTM_SIZE_btm_modif = NumChannels 8 NumModulators 2
BTM_SIZE_btm_resampler = NumChannels 16 NumModulators 2
BTM_SIZE_btm_pair = NumChannels 2 NumModulators 2
BTM_SIZE_btm_final_fir = NumChannels 16 MaxTaps 256
BTM_SIZE_btm_halfband = NumStreams 64
export VERILOG_TOP_PARAMS ?= $(BTM_SIZE_$(DESIGN_NAME))

BTM_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(BTM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(BTM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# units with many ports for their area get a sparser core, so the pins fit around it
BTM_UTIL_btm_local_cfg = 10
BTM_UTIL_btm_timebase = 15
# at NumChannels 16 the final filter's two history macros (166.6 um tall) set the core's height
BTM_UTIL_btm_final_fir = 28
export CORE_UTILIZATION ?= $(or $(BTM_UTIL_$(DESIGN_NAME)),40)
export PLACE_DENSITY ?= 0.55
# repair leaves a margin, because hold at the ports and setup both lose a few ps from the estimated
# parasitics of repair to the extracted ones after routing
# The token generator's context inputs reach the write data of its FIFO macros without a register.
# With the 25 ps margin four of them missed hold at BC by up to 2.9 ps once extracted, so its repair
# keeps 50 ps.
BTM_HOLD_MARGIN_btm_token_gen = 50
export HOLD_SLACK_MARGIN ?= $(or $(BTM_HOLD_MARGIN_$(DESIGN_NAME)),25)
export SETUP_SLACK_MARGIN ?= 25
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(BTM_ROOT)/syn/macro_place.tcl
# the platform's grid with fewer M1 to M2 rail vias, because they set the detailed router's memory on
# the large dies of the macro units (320 to 390 um)
export PDN_TCL = $(BTM_ROOT)/syn/pdn.tcl
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=
export PRE_FLOORPLAN_TCL = $(BTM_ROOT)/syn/floorplan_pre.tcl
export POST_FINAL_REPORT_TCL = $(BTM_ROOT)/syn/corner_report.tcl
# a unit's port delays move to the flop of median clock latency once the tree is built
export PRE_CTS_TCL = $(BTM_ROOT)/syn/cts_pre.tcl

# the macro columns fill the left and right core edges, so the pins go on the top and bottom edges
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
# the whole design places its pins at the end of the floorplan, which skips the first global placement
ifeq ($(DESIGN_NAME),btm_dfe)
export POST_PDN_TCL = $(BTM_ROOT)/syn/pdn_post.tcl
endif
