# SYNTHESIS AND LAYOUT

FLOW_HOME  ?= /opt/orfs/flow
ASAP7_DIR  := $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS := $(ASAP7_DIR)/lib/NLDM
SYN_BUILD  := $(BUILD)/syn
SYN_DIR    := $(ROOT)/syn
SYN_SDC    := $(SYN_DIR)/ajg.sdc
SYN_TOP    := ajg_top
SYN_MACROS := fakeram7_2048x39 fakeram7_128x64 fakeram7_256x32 fakeregfile_32x46

SYNTH_MAX_LINE := 2160
PNR_MAX_LINE   := 512

# Each unit keeps its module and ports through synthesis and is proved
# alone. Units in SYN_SIZED_UNITS take the top's MAX_LINE. The overlay's
# reader and converter are second instances of ajg_trd and ajg_cvt, and the
# two converters differ in UNPREMULT, which each proof takes from its own
# instance (SYN_INSTANCE_PARAMS).
SYN_UNITS       := ajg_cfg ajg_tgen ajg_walk ajg_axr ajg_dec ajg_tbw ajg_tbuf ajg_trd ajg_cvt ajg_clr ajg_out ajg_mon
SYN_SIZED_UNITS := ajg_cfg ajg_walk ajg_tbw ajg_tbuf ajg_trd
SYN_INSTANCE_PARAMS := UNPREMULT
SYN_INSTANCES   := $(patsubst ajg_%,u_%,$(SYN_UNITS)) g_overlay.u_trd_ovl g_overlay.u_cvt_ovl

# Slow corner, regular Vt, as the layout's WC corner. The macros' libraries
# are in ns and serve every corner. They come after the cells, because the
# first library sets the time unit (ps).
SYN_WC_LIBS := \
	$(ASAP7_LIBS)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIBS)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIBS)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIBS)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIBS)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(foreach m,$(SYN_MACROS),$(ASAP7_LIBS)/$(m).lib)
SYN_LEFS := \
	$(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
	$(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
	$(foreach m,$(SYN_MACROS),$(ASAP7_DIR)/lef/$(m).lef)
SYN_DEFINES := AJG_SYNTH_MACROS

# The platform keeps the weakest drives, scan flops and clock gates out of the
# design to ease routing.
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_TIE_HIGH := TIEHIx1_ASAP7_75t_R H
SYNTH_TIE_LOW  := TIELOx1_ASAP7_75t_R L

.PHONY: synth pnr pnr-equiv gls

# FULL SIZE SYNTHESIS
synth:
	@rm -rf $(SYN_BUILD)/full && mkdir -p $(SYN_BUILD)/full
	$(call synth_run,$(abspath $(RTL_F)),$(SYN_TOP),MAX_LINE=$(SYNTH_MAX_LINE),$(SYN_DEFINES),$(SYN_SDC),$(SYN_WC_LIBS),$(SYN_LEFS),$(SYN_BUILD)/full,$(SYN_UNITS)) \
	  > $(SYN_BUILD)/full/synth.log 2>&1 || { tail -20 $(SYN_BUILD)/full/synth.log; exit 1; }
	@grep -E '^(Warning|ERROR)' $(SYN_BUILD)/full/synth.log || true
	$(SYN_DIR)/report.py synth $(SYN_BUILD)/full $(SYN_INSTANCES)

# LAYOUT
# The RTL is copied first, so that synthesis and the proofs read the same
# sources while the tree moves on.
SYN_PNR     := $(SYN_BUILD)/pnr
SYN_RTL     := $(SYN_PNR)/rtl
SYN_RESULTS := $(SYN_PNR)/results/asap7/ajg/base
SYN_REPORTS := $(SYN_PNR)/reports/asap7/ajg/base
SYN_EQUIV   := $(SYN_PNR)/equiv

# Slow library copy with the fast corner's unconditioned arcs (config.mk)
SYN_ARC_LIB := $(SYN_PNR)/lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib

pnr:
	@rm -rf $(SYN_PNR) && mkdir -p $(SYN_PNR)/synth $(SYN_PNR)/lib
	cp -r $(dir $(abspath $(RTL_F))) $(SYN_RTL)
	$(SYN_DIR)/lib_arcs.py $(ASAP7_LIBS)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	  $(ASAP7_LIBS)/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz $(SYN_ARC_LIB)
	$(call synth_run,$(SYN_RTL)/$(notdir $(RTL_F)),$(SYN_TOP),MAX_LINE=$(PNR_MAX_LINE),$(SYN_DEFINES),$(SYN_SDC),$(SYN_WC_LIBS),$(SYN_LEFS),$(SYN_PNR)/synth,$(SYN_UNITS)) \
	  > $(SYN_PNR)/synth/synth.log 2>&1 || { tail -20 $(SYN_PNR)/synth/synth.log; exit 1; }
	$(SYN_DIR)/report.py synth $(SYN_PNR)/synth $(SYN_INSTANCES) || true
	env MAKEFLAGS= make -C $(SYN_PNR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(SYN_DIR)/config.mk WORK_HOME=$(SYN_PNR) \
	  $(PNR_FLOW_VARS) NUM_CORES=$(JOBS) finish \
	  > $(SYN_PNR)/flow.log 2>&1 || { tail -40 $(SYN_PNR)/flow.log; exit 1; }
	@status=0; \
	$(SYN_DIR)/report.py pnr $(SYN_REPORTS) $(SYN_INSTANCES) || status=1; \
	$(MAKE) --no-print-directory pnr-equiv || status=1; \
	exit $$status

# EQUIVALENCE
# Each unit module of the synthesized netlist is proved against its own RTL,
# and the top module against the RTL top with the units as black boxes. A
# unit whose instances came out unlike is written in variants (ajg_trd and
# ajg_trd$1, job ajg_trd.1, or ajg_cvt__c29fadbd, job ajg_cvt.c29fadbd, for
# instances with other parameters), and each variant gets its own proof. The
# list is read from the netlist, which must hold every unit and nothing else.
# The routed netlist, which the layout flattens, is then proved against the
# whole synthesized netlist. The checker refuses inputs in its own working
# folder, so each job keeps them one level below.
SYN_ROUTED  := $(SYN_RESULTS)/6_final.v
SYN_NETLIST := $(SYN_PNR)/synth/$(SYN_TOP).v
SYN_TREE    := $(SYN_EQUIV)/rtl_tree.json

pnr-equiv:
	@rm -rf $(SYN_EQUIV) && mkdir -p $(SYN_EQUIV)
	@units=$$($(SYN_DIR)/split_modules.py --units $(SYN_NETLIST) $(SYN_TOP) $(SYN_UNITS)) \
	  || { echo "equivalence: FAIL (unit list)"; exit 1; }; \
	jobs="$$(printf 'synth/%s ' $$units $(SYN_TOP)) routed/$(SYN_TOP)"; \
	$(MAKE) --no-print-directory -k -j$(JOBS) $$(printf '$(SYN_EQUIV)/%s/status ' $$jobs) || true; \
	status=0; \
	printf '%-8s %-18s %6s %6s\n' netlist module exit time; \
	for job in $$jobs; do \
	  read code seconds < $(SYN_EQUIV)/$$job/status 2>/dev/null || { code=none; seconds=-; }; \
	  printf '%-8s %-18s %6s %5ss\n' $$(dirname $$job) $$(basename $$job) $$code $$seconds; \
	  [ "$$code" = 0 ] || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "equivalence: PASS"; \
	else echo "equivalence: FAIL (logs in $(SYN_EQUIV))"; fi; \
	exit $$status

# The elaborated RTL top, from which each unit proof takes the parameters of
# its instance. The RAM macros are cells of the platform and have no RTL.
$(SYN_TREE):
	@mkdir -p $(@D)
	@slang -q -F $(SYN_RTL)/$(notdir $(RTL_F)) --top $(SYN_TOP) -G MAX_LINE=$(PNR_MAX_LINE) \
	  $(foreach d,$(SYN_DEFINES),-D $(d)) --ignore-unknown-modules \
	  --ast-json $@.part --ast-json-scope $(SYN_TOP) && mv $@.part $@

# One unit or variant, or the top with the units as boxes, against its RTL.
# A variant that matches no instance, or instances that disagree in a
# parameter, fails the job before its proof. The top module's instances are
# renamed to the boxes that the reference gives the same instances.
$(SYN_EQUIV)/synth/%/status: | $(SYN_TREE)
	@mkdir -p $(@D)/in
	@$(SYN_DIR)/split_modules.py --params $(SYN_NETLIST) $(SYN_TOP) $* $(SYN_TREE) \
	  $(SYN_INSTANCE_PARAMS) > $(@D)/params
	@$(call synth_ref,$(SYN_RTL)/$(notdir $(RTL_F)),$(basename $*),$(if $(filter $(basename $*),$(SYN_TOP) $(SYN_SIZED_UNITS)),MAX_LINE=$(PNR_MAX_LINE)),$(SYN_DEFINES),$(SYN_WC_LIBS),$(@D)/in/ref.v,$(if $(filter $*,$(SYN_TOP)),$(SYN_UNITS)),$(@D)/params) \
	  > $(@D)/ref.log 2>&1
	@$(SYN_DIR)/split_modules.py $(SYN_NETLIST) $* $(@D)/in/net.v $(@D)/in/ref.v
	@start=$$(date +%s); \
	( $(call equiv_run,$(@D),$(basename $*),$(SYN_WC_LIBS),rst_n) ) > $(@D)/run.log 2>&1; \
	echo $$? $$(( $$(date +%s) - start )) > $@

# The routed netlist against the synthesized one. The reference run only
# supplies the pins of the RAM macros.
$(SYN_EQUIV)/routed/$(SYN_TOP)/status:
	@mkdir -p $(@D)/in
	@cp $(SYN_PNR)/synth/$(SYN_TOP).v $(@D)/in/golden.v
	@cp $(SYN_ROUTED) $(@D)/in/net.v
	@$(call synth_ref,$(SYN_RTL)/$(notdir $(RTL_F)),$(SYN_TOP),MAX_LINE=$(PNR_MAX_LINE),$(SYN_DEFINES),$(SYN_WC_LIBS),$(@D)/in/ref.v) \
	  > $(@D)/ref.log 2>&1
	@start=$$(date +%s); \
	( $(call equiv_gates_run,$(@D),$(SYN_TOP),$(SYN_WC_LIBS),rst_n) ) > $(@D)/run.log 2>&1; \
	echo $$? $$(( $$(date +%s) - start )) > $@

# NETLIST SIMULATION
# The 512-pixel netlist runs one top-level test from unknown register
# values, without the checkers that bind into RTL instances, and with a
# check that the control outputs are known from the first reset on.
SYN_GLS       := $(SYN_BUILD)/gls
GLS_TEST      ?= rot90_small_linear
GLS_SEED      ?= 1
GLS_CELLS     := $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(ASAP7_DIR)/verilog/stdcell/empty.v
GLS_MODELS    := $(foreach m,$(SYN_MACROS),dv/models/$(m).v) dv/models/ajg_known_outputs.sv
GLS_DEFINES   := AJG_GATES

gls: $(MODEL_SRCS)
	@rm -rf $(SYN_GLS) && mkdir -p $(SYN_GLS)/synth
	$(call synth_run,$(abspath $(RTL_F)),$(SYN_TOP),MAX_LINE=$(PNR_MAX_LINE),$(SYN_DEFINES),$(SYN_SDC),$(SYN_WC_LIBS),$(SYN_LEFS),$(SYN_GLS)/synth,$(SYN_UNITS)) \
	  > $(SYN_GLS)/synth/synth.log 2>&1 || { tail -20 $(SYN_GLS)/synth/synth.log; exit 1; }
	$(call gls_run,$(TB_F),$(SYN_GLS)/synth/$(SYN_TOP).v $(GLS_CELLS) $(GLS_MODELS),$(MODEL_SRCS),tb,$(GLS_SEED),MAX_LINE=$(PNR_MAX_LINE),$(GLS_DEFINES),+TEST=$(GLS_TEST) +SEED=$(GLS_SEED)) \
	  2>&1 | tee $(SYN_GLS)/sim.log; test $${PIPESTATUS[0]} -eq 0
