# Layout of one block on ASAP7 from a synthesized netlist
#
# The caller sets KUF_ROOT (the repository), KUF_PNR_TOP (the top module),
# KUF_PNR_BUILD (a name for the run) and KUF_PNR_NETLIST (the netlist).

export PLATFORM        = asap7
export DESIGN_NAME     = $(KUF_PNR_TOP)
export DESIGN_NICKNAME = $(KUF_PNR_BUILD)

export SYNTH_NETLIST_FILES = $(KUF_PNR_NETLIST)
export VERILOG_FILES       = $(KUF_PNR_NETLIST)
export SDC_FILE            = $(KUF_ROOT)/syn/kuf.sdc

# Floorplan
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Corners: the slow one drives the steps, both are reported
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold is closed at the fast corner with a little margin
export HOLD_SLACK_MARGIN  = 10
export SETUP_SLACK_MARGIN = 0

# RAM macros
# The RAM wrapper puts every array over 4,096 bits on one of these. A build
# without RAMs reads them too and places none.
KUF_PNR_RAMS = fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39

export ADDITIONAL_LEFS  = $(foreach ram,$(KUF_PNR_RAMS),$(FLOW_HOME)/platforms/asap7/lef/$(ram).lef)
export ADDITIONAL_LIBS  = $(foreach ram,$(KUF_PNR_RAMS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(ram).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Worst slack of each corner and unrouted nets, for the layout check
export POST_FINAL_REPORT_TCL = $(KUF_ROOT)/syn/pnr/signoff.tcl
