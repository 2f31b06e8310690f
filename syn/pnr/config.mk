# ============================================================================
# config.mk : layout of one unit of the reduced build on ASAP7
# ============================================================================

# DESIGN_NAME, DESIGN_NICKNAME and SYNTH_NETLIST_FILES come from the make call
LAYOUT_DIR          := $(dir $(DESIGN_CONFIG))

export PLATFORM     = asap7
export SDC_FILE     = $(LAYOUT_DIR)scw_unit.sdc

# ----------------------------------------------------------------------------
# Corners and macros
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_64x64.lib \
                         $(LIB_DIR)/fakeregfile_32x46.lib

export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The macros have no layout of their own in the platform's GDS
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Pins on every track, because the aligner's 3,840 LLR bits in and out need
# more places than every second track of its die edge gives
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
export TNS_END_PERCENT   = 100
export SETUP_SLACK_MARGIN = 0
# Repair times hold on global-route parasitics and sign-off on extraction
# after detailed routing, which cost scw_rxalign up to 4 ps on register to
# register paths at BC, so hold repair aims 20 ps past zero.
export HOLD_SLACK_MARGIN = 20

# The entry delay of scw_wctl and the posterior conveyor of scw_wmem are
# chains of registers, each feeding the next directly, and the LLR inputs of
# scw_wctl go straight to the first of them. The 16,631 input bits of
# scw_proc.1 each need a chain of about 17 BUFx4 at BC, and its first runs
# filled the rows at the pin edge with them. Each of those ends needs a hold
# cell of its own at BC, and hold repair stops at a fixed count of inserted
# cells, so the platform's hold buffers (HB1xp67 to HB4xp67) are let
# through. HB4xp67 gives two and a half times the delay of a BUFx2 at BC,
# and 1.7 times that of a BUFx4 of the same area. The margin is 10 ps, still
# more than twice what extraction was seen to take after repair. The
# platform sets its list after this file is read, hence the override.
# scw_txfrm lets them through for the same reason (see Framer below), and
# scw_stat for its outputs. Its tree reaches the registers 47 to 61 ps after
# the clock port at BC, so against the boundary latency of 400 ps each of its
# 576 outputs needs some 300 ps of hold cells, and with plain buffers both
# hold repairs stopped at their cell limit, 111.24 ps short at BC.
ifneq ($(filter $(DESIGN_NICKNAME),scw_wctl scw_wmem scw_proc.0 scw_proc.1 scw_txfrm scw_stat),)
override DONT_USE_CELLS  = *x1p*_ASAP7* *xp2_ASAP7* *xp25_ASAP7* *xp33_ASAP7* \
                           *xp5_ASAP7* *xp75_ASAP7* AOI31xp67_ASAP7* \
                           INVxp67_ASAP7* NAND2xp67_ASAP7* NOR2xp67_ASAP7* \
                           OAI31xp67_ASAP7* SDF* ICG*
export DONT_USE_CELLS
endif

ifneq ($(filter $(DESIGN_NICKNAME),scw_wctl scw_wmem scw_proc.0 scw_proc.1),)
export HOLD_SLACK_MARGIN = 10
endif

# Hold repair goes on after the clock tree step's own repair, which stops at
# its default limit of inserted cells (hold_repair.tcl). scw_wctl needs about
# 12,800 padded ends, scw_proc.1 about 23,000 and scw_wmem about 90,400, more
# than that limit lets through.
ifneq ($(filter $(DESIGN_NICKNAME),scw_wctl scw_wmem scw_proc.0 scw_proc.1 scw_stat),)
export POST_CTS_TCL        = $(LAYOUT_DIR)hold_repair.tcl
export HOLD_BUFFER_PERCENT = 60
endif

# The output chains of scw_stat take several hold cells for each of its
# few thousand cells, so its hook may add as many cells as the unit holds.
ifeq ($(DESIGN_NICKNAME),scw_stat)
export HOLD_BUFFER_PERCENT = 100
endif

# scw_proc.1 pads every input path with a chain of hold cells at BC. Its
# first run packed those cells into full rows, the cells that made way cost
# setup, and it missed WC setup after global routing. The lower density
# leaves room beside the chains, and the setup margin keeps hold repair from
# taking slack that the routes will need. scw_wmem inserted 117,649 hold
# cells in its third run, a third of its routed cells, and the chains on its
# wb_delta inputs took WC setup to -99.88 ps, so it takes the same settings.
# scw_proc.0 has the same inputs. With the platform's defaults its hold
# repair after the clock tree had inserted 53,554 buffers and stood at
# -118 ps, with its passes undone because the rows at its pins were full, so
# it takes every setting of scw_proc.1.
ifneq ($(filter $(DESIGN_NICKNAME),scw_wmem scw_proc.0 scw_proc.1),)
export PLACE_DENSITY      = 0.45
export SETUP_SLACK_MARGIN = 50
endif

# The four-to-one lane select sits between the rd_post inputs and the read
# register of scw_proc.1, so those input paths carry the select as well as
# the hold chains, and the run with a 50 ps margin missed WC setup by
# 40.24 ps on one of them. Its hold repair keeps a wider setup margin.
ifeq ($(DESIGN_NICKNAME),scw_proc.1)
export SETUP_SLACK_MARGIN = 120
endif

# The processors missed BC hold after extraction on the outputs of their
# passed-on rows (next.rows), by 6.97 ps in scw_proc.0 and 24.92 ps in
# scw_proc.1, where repair on global routes had left 10 ps. Their hold
# repairs see 60 ps of hold uncertainty on output paths, the 20 ps of the
# constraints and 40 ps for extraction (port_hold.tcl). Sign-off keeps 20 ps.
# scw_txfrm missed BC hold by 6.50 ps in the same way, on its ev.tx_block
# output, whose registers are clocked about 200 ps after the clock port at
# BC. Its one hold repair that sees the setting is the one after global
# routing (limit_repair.tcl).
ifneq ($(filter $(DESIGN_NICKNAME),scw_proc.0 scw_proc.1 scw_txfrm),)
export PORT_HOLD_UNCERTAINTY = 60
endif

# The posterior conveyor of scw_wmem passes from one segment to the next
# through an inverter alone, and detailed routing took at least 12 ps of hold
# slack at BC from such a path after repair had left it 10 ps. Its hold
# margin goes back to 20 ps.
ifeq ($(DESIGN_NICKNAME),scw_wmem)
export HOLD_SLACK_MARGIN  = 20
endif

# The conveyor of scw_wmem pads about 98,000 register ends for the 50 ps
# hold uncertainty, and its 16,848 input bits take chains of up to 580 ps
# against a clock tree of 340 to 640 ps latency at WC. Its repair after the
# clock tree stopped at 60 % with 209,381 hold cells and ends still 523 ps
# short, and it needs some 280,000, so it takes the most that repair_timing
# accepts. The rows at those ends were full, so its placement is spread
# further.
ifeq ($(DESIGN_NICKNAME),scw_wmem)
export HOLD_BUFFER_PERCENT = 100
export PLACE_DENSITY       = 0.35
endif

# scw_wmem now has 32,799 pins, and the die of 40 % utilization gives
# 26,796 pin places on its 1,292 um edge, so pin placement stops. At 24 %
# the edge is about 1,664 um and gives some 34,500 places, 5 % to spare.
ifeq ($(DESIGN_NICKNAME),scw_wmem)
export CORE_UTILIZATION   = 24
endif

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------
# Resets drive every register and are buffered only by the repair after
# global placement, so their paths are left untimed in the two steps before
# it (see reset_untimed.tcl).
export PRE_FLOORPLAN_TCL    = $(LAYOUT_DIR)reset_untimed.tcl
export POST_FLOORPLAN_TCL   = $(LAYOUT_DIR)reset_timed.tcl
export PRE_GLOBAL_PLACE_TCL = $(LAYOUT_DIR)reset_untimed.tcl

export PRE_MACRO_PLACE_TCL   = $(LAYOUT_DIR)macro_fence.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)signoff_report.tcl

# Slew and load are repaired once more after the hold cells of global
# routing (limit_repair.tcl), which keeps a wider slew margin of its own.
# These margins apply to every other repair of slew and load. Extraction
# after detailed routing put 78 hold cells of scw_wmem up to 30.76 ps (10 %)
# above the 320 ps slew limit, so twice that is kept in hand.
export POST_GLOBAL_ROUTE_TCL = $(LAYOUT_DIR)limit_repair.tcl
export SLEW_MARGIN           = 20
export CAP_MARGIN            = 20

# Five pins of scw_proc.1 missed the slew limit after extraction at the far
# end of single-load nets of 94 to 102 um in the rows along the die edge,
# at 1.5 to 2.6 times their global-route slew, which no slew margin covers.
# Cutting every wire past 60 um (LIMIT_WIRE_LENGTH) took WC setup of
# scw_proc.1 to -362.64 ps on its permutation paths, and the repairs that
# followed left -208.62 ps. In scw_wmem the same limit cut 9,241 nets after
# the last setup repair and took WC setup from 50.10 ps to -261.69 ps at
# sign-off, on a write-back path with six of its buffers. Neither unit
# keeps it.
#
# The five nets lay within 8 um of the die edge and spanned 94 to 102 um
# between their cells. Instead, each net of one load over 70 um with both
# ends within 10 um of the edge gets a BUFx4 halfway (limit_repair.tcl), and
# the long paths inside the die are left as they are.
ifneq ($(filter $(DESIGN_NICKNAME),scw_wmem scw_proc.1),)
export EDGE_NET_LENGTH       = 70
export EDGE_NET_BAND         = 10
export EDGE_NET_BUFFER       = BUFx4_ASAP7_75t_R
endif

# ----------------------------------------------------------------------------
# Framer
# ----------------------------------------------------------------------------
# The clock tree of scw_txfrm reaches its registers 180 to 400 ps late, so
# every path from an input port needs a chain of hold cells against the 50 ps
# minimum input delay. With buffers alone both hold repairs stopped at their
# limit of inserted cells and left 47 ps of hold to repair. The platform's
# hold buffers are let through, as for scw_wctl and scw_wmem (see the
# override list under Timing repair).

# The hold chains of scw_txfrm took WC setup to -18.01 ps after extraction,
# on a path from the from_enc.phase input to u_line.scrambled that carried
# about 1,430 ps of hold cells. Hold cells keep 50 ps of setup slack, as in the
# processors.
ifeq ($(DESIGN_NICKNAME),scw_txfrm)
export SETUP_SLACK_MARGIN = 50
endif
