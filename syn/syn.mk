# SYNTHESIS AND LAYOUT

FLOW_HOME  ?= /opt/orfs/flow
ASAP7_DIR  := $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS := $(ASAP7_DIR)/lib/NLDM
SYN_BUILD  := $(BUILD)/syn
SYN_DIR    := $(ROOT)/syn
SYN_SDC    := $(SYN_DIR)/ajg.sdc
SYN_TOP    := ajg_top
SYN_MACRO  := fakeram7_2048x39

SYNTH_MAX_LINE := 2160
PNR_MAX_LINE   := 512

# Slow corner, regular Vt, as the layout's WC corner
SYN_WC_LIBS := \
	$(ASAP7_LIBS)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIBS)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIBS)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIBS)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIBS)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIBS)/$(SYN_MACRO).lib
SYN_LEFS := \
	$(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
	$(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
	$(ASAP7_DIR)/lef/$(SYN_MACRO).lef
SYN_DEFINES := AJG_SYNTH_MACROS

# The platform keeps the weakest drives, scan flops and clock gates out of the
# design to ease routing.
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_TIE_HIGH := TIEHIx1_ASAP7_75t_R H
SYNTH_TIE_LOW  := TIELOx1_ASAP7_75t_R L

.PHONY: synth pnr pnr-equiv

# FULL SIZE SYNTHESIS
synth:
	@rm -rf $(SYN_BUILD)/full && mkdir -p $(SYN_BUILD)/full
	$(call synth_run,$(ROOT)/$(RTL_F),$(SYN_TOP),MAX_LINE=$(SYNTH_MAX_LINE),$(SYN_DEFINES),$(SYN_SDC),$(SYN_WC_LIBS),$(SYN_LEFS),$(SYN_BUILD)/full) \
	  2>&1 | tee $(SYN_BUILD)/full/synth.log; test $${PIPESTATUS[0]} -eq 0
	$(SYN_DIR)/report.py synth $(SYN_BUILD)/full

# LAYOUT AND EQUIVALENCE
# The flow takes the netlist of the reduced line length, and the routed
# netlist is then proved against the RTL at the same size.
SYN_PNR     := $(SYN_BUILD)/pnr
SYN_RESULTS := $(SYN_PNR)/results/asap7/ajg/base
SYN_REPORTS := $(SYN_PNR)/reports/asap7/ajg/base
SYN_EQUIV   := $(SYN_PNR)/equiv

pnr:
	@rm -rf $(SYN_PNR) && mkdir -p $(SYN_PNR)/synth
	$(call synth_run,$(ROOT)/$(RTL_F),$(SYN_TOP),MAX_LINE=$(PNR_MAX_LINE),$(SYN_DEFINES),$(SYN_SDC),$(SYN_WC_LIBS),$(SYN_LEFS),$(SYN_PNR)/synth) \
	  > $(SYN_PNR)/synth/synth.log 2>&1 || { tail -20 $(SYN_PNR)/synth/synth.log; exit 1; }
	$(SYN_DIR)/report.py synth $(SYN_PNR)/synth || true
	env MAKEFLAGS= make -C $(SYN_PNR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(SYN_DIR)/config.mk WORK_HOME=$(SYN_PNR) \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(JOBS) finish \
	  > $(SYN_PNR)/flow.log 2>&1 || { tail -40 $(SYN_PNR)/flow.log; exit 1; }
	@status=0; \
	$(SYN_DIR)/report.py pnr $(SYN_REPORTS) || status=1; \
	$(MAKE) --no-print-directory pnr-equiv || status=1; \
	exit $$status

# The proof can be run again alone on the last layout.
pnr-equiv:
	@rm -rf $(SYN_EQUIV) && mkdir -p $(SYN_EQUIV)/in
	cp $(SYN_RESULTS)/6_final.v $(SYN_EQUIV)/in/net.v
	cp -r $(SYN_PNR)/synth/stages $(SYN_EQUIV)/in/stages
	$(call synth_ref,$(ROOT)/$(RTL_F),$(SYN_TOP),MAX_LINE=$(PNR_MAX_LINE),$(SYN_DEFINES),$(SYN_WC_LIBS),$(SYN_EQUIV)/in/ref.v) \
	  > $(SYN_EQUIV)/ref.log 2>&1 || { cat $(SYN_EQUIV)/ref.log; exit 1; }
	@( $(call equiv_run,$(SYN_EQUIV),$(SYN_TOP),$(SYN_WC_LIBS),rst_n) ) > $(SYN_EQUIV)/run.log 2>&1; \
	status=$$?; tail -3 $(SYN_EQUIV)/run.log; \
	if [ $$status -eq 0 ]; then echo "equivalence: PASS"; \
	else echo "equivalence: FAIL (exit $$status)"; exit 1; fi
