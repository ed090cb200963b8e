# DESIGN
# The Makefile sets PLT_ROOT to the repository and PLT_TOP to plt_top or to one unit.
export DESIGN_NAME      = $(PLT_TOP)
export DESIGN_NICKNAME  = $(PLT_TOP)
export PLATFORM         = asap7

export VERILOG_FILES        = $(addprefix $(PLT_ROOT)/,$(shell cat $(PLT_ROOT)/rtl/plt.f))
export VERILOG_INCLUDE_DIRS = $(PLT_ROOT)/rtl
export VERILOG_DEFINES      = -DSYNTHESIS
export SDC_FILE             = $(PLT_ROOT)/syn/constraint.sdc

# CLOCK TREE
# syn/cts.tcl sets the port clock latency from the new tree and then repairs timing in place of
# the flow's own step.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(PLT_ROOT)/syn/cts.tcl

# Hold is repaired to 0 ps. With 50 ps to spare, set after detailed routing took up to 42 ps from
# plt_frame outputs that global routing had left at +0.3 ps at BC, plt_trig needed over 5,000 buffers
# to lift its 3,268 direct flop-to-flop and output paths by 10 ps and stopped at the resizer's buffer
# limit. plt_ctl was laid out with the margin and keeps it. plt_frame is repaired with 20 ps to
# spare, because after a repair to 0 ps against global routing, detailed routing left the read
# address of its derandomizer macro at -2.6 ps at BC.
export HOLD_SLACK_MARGIN      = 0
ifeq ($(PLT_TOP),plt_ctl)
export HOLD_SLACK_MARGIN      = 50
endif
ifeq ($(PLT_TOP),plt_frame)
export HOLD_SLACK_MARGIN      = 20
endif

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# HIERARCHY
# The instances of each module below are synthesized once and kept as instances. Every unit of
# make pnr is kept, so plt_top has the same unit boundaries as the unit layouts and each cell name
# starts with the instance name of its unit, which the boundary check in sta.tcl relies on. Inside
# the units, the voters keep the configuration copies apart, and the mask banks and sweeps are
# repeated bodies.
export SYNTH_CANONICALIZE_TCL = $(PLT_ROOT)/syn/hierarchy.tcl
export PLT_KEEP_MODULES       = plt_timebase plt_cap plt_buf plt_trig plt_match plt_frame plt_mask \
                                plt_ctl plt_mask_bank plt_mask_sweep plt_tmr_vote

# RAM MACROS
RAM_MACROS = fakeram7_256x32 fakeram_256x64 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55
export MACRO_PLACE_HALO = 2 2

# The derandomizer macro is 166.6 um tall, so the plt_frame core is made tall and sparse
# enough to hold it with its halo.
ifeq ($(PLT_TOP),plt_frame)
export CORE_UTILIZATION  = 20
export CORE_ASPECT_RATIO = 2
endif

# plt_buf is placed at a lower target density than the other units. Its layout at 0.55 was
# stopped at 22 GB in the second routing pass, and at 0.45 the router needed about the same memory
# (20.1 GB) but ran to the end.
ifeq ($(PLT_TOP),plt_buf)
export PLACE_DENSITY = 0.45
endif
