export PLATFORM        = asap7
export DESIGN_NAME     = ajg_top
export DESIGN_NICKNAME = ajg

# The netlist comes from the synthesis step of syn.mk, at the reduced line
# length, so the flow's own synthesis is skipped.
export SYNTH_NETLIST_FILES ?= $(WORK_HOME)/synth/ajg_top.v
export VERILOG_FILES        = $(SYNTH_NETLIST_FILES)
export SDC_FILE             = $(DESIGN_DIR)/ajg.sdc

# CORNERS
# The slow simple-cell library is replaced by a copy from syn.mk that also
# holds the unconditioned XOR2, XNOR2 and HA arcs of the fast library, so
# that the fast corner times them. Each such arc takes the faster of its two
# conditioned tables, which leaves setup at the slow corner as it was.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(filter-out %/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz,$(WC_NLDM_LIB_FILES)) \
                      $(WORK_HOME)/lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
AJG_MACROS = fakeram7_2048x39 fakeram7_128x64 fakeram7_256x32 fakeregfile_32x46
export ADDITIONAL_LEFS  = $(foreach m,$(AJG_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(AJG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60

# TIMING REPAIR
# Hold is repaired with 30 ps to spare, because the RAM write-data pins lost
# up to 24 ps at BC between the last repair and the routed extraction.
export HOLD_SLACK_MARGIN = 30

# REPORTS
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/final_report.tcl
