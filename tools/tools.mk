# Commands of the simulator, synthesis, router and equivalence checker

SIM_BIN   ?= poppy
SYNTH_BIN ?= gatesyn
PNR_BIN   ?= laypnr
EQUIV_BIN ?= eqcheck

# SIMULATION
# $(call sim_run,file lists,C sources,top,seed,parameters,plusargs[,randomized module])
sim_run = $(SIM_BIN) sim $(foreach f,$(1),-F $(f)) $(2) --top $(3) --seed $(4) \
	--two-state=random:$(4) --two-state-module $(or $(7),ajg_top) \
	$(foreach p,$(5),-G$(p)) $(6)

# ELABORATION
# $(call elab_run,file list,top,parameters)
elab_run = $(SYNTH_BIN) lint --top $(2) --rules chip --no-latches -F $(1) \
	$(foreach p,$(3),-G$(p))

tool_versions = $(SIM_BIN) --version; $(SYNTH_BIN) --version; \
	$(PNR_BIN) -version; $(EQUIV_BIN) --version
