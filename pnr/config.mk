# Layout of one unit of the LANES 1 build on ASAP7
# PNR_UNIT names the unit and PNR_NETLIST its synthesized netlist.
export PLATFORM    = asap7
export DESIGN_NAME = $(PNR_UNIT)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_REPO)/syn/bcpr/bcpr.sdc

# MACROS
# Arrays over 4,096 bits are on the one-port fakeram macros. Their Liberty
# files have one corner, so the same files serve both.
PNR_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# Setup and hold are signed off at the slow and the fast corner.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The low utilization leaves room on the small units for the 166 um tall
# 2048x39 macros.
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.60
export CORE_MARGIN = 2

# Hold is repaired to 20 ps before routing, because the routed wires move it
# by about that much.
export HOLD_SLACK_MARGIN ?= 20
export SETUP_SLACK_MARGIN ?= 0

export NUM_CORES ?= 4

# LOGIC KEPT IN REPAIR
# The FFT units keep the synthesized logic and pin order in the setup repair,
# so that the equivalence check of the routed netlist meets the same logic
# as the synthesis stages that guide it. Their butterflies are the slowest
# part of the block to prove.
PNR_KEEP_LOGIC = bcpr_theta bcpr_int_fft
export SKIP_PIN_SWAP = $(if $(filter $(PNR_UNIT),$(PNR_KEEP_LOGIC)),1,0)

# EQUIVALENCE
# The units of PNR_EQ_VIA_SYNTH are proved in two links. The routed netlist
# is proved equal to the synthesized one by yosys and ABC
# (pnr/equivalence.sh), and the synthesized netlist equal to the RTL.
# The units of PNR_EQ_BY_HIERARCHY keep the submodules that their
# PNR_HIER_MODULES line names as modules of their own through synthesis and
# layout, and are proved module by module, each against its RTL with the
# kept modules below it as black boxes. The flat check of the routed
# bcpr_theta against its RTL gave no answer within 45 minutes. The Makefile
# reads these lines as they stand, so each must stay on one line.
PNR_EQ_VIA_SYNTH =
PNR_EQ_BY_HIERARCHY = bcpr_theta
PNR_HIER_MODULES_bcpr_theta = bcpr_fft_inv bcpr_fft_inv_twiddle bcpr_fft_dit_rotate bcpr_fft_dit_stage bcpr_theta_ctrl bcpr_theta_fifo bcpr_theta_sincos bcpr_theta_rot
export OPENROAD_HIERARCHICAL = $(if $(filter $(PNR_UNIT),$(PNR_EQ_BY_HIERARCHY)),1,0)

# HOOKS
export POST_CTS_TCL = $(PNR_REPO)/pnr/post_cts.tcl
export POST_FINAL_REPORT_TCL = $(PNR_REPO)/pnr/signoff.tcl
