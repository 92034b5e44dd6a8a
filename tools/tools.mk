# Commands of the simulator, synthesis, router and equivalence checker

SIM_BIN   ?= poppy
SYNTH_BIN ?= gatesyn
PNR_BIN   ?= laypnr
EQUIV_BIN ?= eqcheck

# SIMULATION
# Tests run side by side, one to a core, so each takes one thread for its
# build and its run. More threads cost CPU time without making a small test
# shorter.
SIM_THREADS ?= 1

# A run ends at its 50th error. A fault that trips an assertion on every cycle
# would otherwise write gigabytes of log and run on to the test's watchdog.
SIM_ERROR_LIMIT ?= 50

# $(call sim_run,file lists,C sources,top,seed,parameters,plusargs[,randomized module])
sim_run = $(SIM_BIN) sim --threads $(SIM_THREADS) --build-threads $(SIM_THREADS) \
	--stop-after-errors $(SIM_ERROR_LIMIT) \
	$(foreach f,$(1),-F $(f)) $(2) --top $(3) --seed $(4) \
	--two-state=random:$(4) --two-state-module $(or $(7),ajg_top) \
	$(foreach p,$(5),-G$(p)) $(6)

# ELABORATION
# $(call elab_run,file list,top,parameters)
# The RAM wrappers are read with their macro tiling, as synthesis sees them.
ELAB_MODELS := fakeram7_2048x39 fakeram7_128x64 fakeram7_256x32 fakeregfile_32x46
elab_run = $(SYNTH_BIN) lint --top $(2) --rules chip --no-latches \
	-DAJG_SYNTH_MACROS $(foreach m,$(ELAB_MODELS),--ours dv/models/$(m).v) -F $(1) \
	$(foreach p,$(3),-G$(p))

tool_versions = $(SIM_BIN) --version; $(SYNTH_BIN) --version; \
	$(PNR_BIN) -version; $(EQUIV_BIN) --version

# NETLIST SIMULATION
# $(call gls_run,file lists,netlist and models,C sources,top,seed,parameters,defines,plusargs)
# Registers start unknown: no two-state start, and no timing checks.
gls_run = $(SIM_BIN) sim $(foreach f,$(1),-F $(f)) $(2) $(3) --top $(4) --seed $(5) \
	-nospecify $(foreach d,$(7),+define+$(d)) $(foreach p,$(6),-G$(p)) $(8)

# SYNTHESIS
# $(call synth_run,file list,top,parameters,defines,constraints,libraries,LEFs,output folder,kept modules)
SYNTH_SCRIPT := $(ROOT)/tools/synth.tcl
synth_run = TMPDIR=/tmp SYNTH_FILE_LIST=$(1) SYNTH_TOP=$(2) SYNTH_PARAMS="$(3)" \
	SYNTH_DEFINES="$(4)" SYNTH_SDC=$(5) SYNTH_LIBS="$(6)" SYNTH_LEFS="$(7)" \
	SYNTH_OUT=$(8) SYNTH_KEEP="$(9)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	SYNTH_TIE_HIGH="$(SYNTH_TIE_HIGH)" SYNTH_TIE_LOW="$(SYNTH_TIE_LOW)" \
	SYNTH_THREADS=$(JOBS) $(SYNTH_BIN) $(SYNTH_SCRIPT)

# $(call synth_ref,file list,top,parameters,defines,libraries,output file,black boxes[,parameter file])
# The parameter file holds further NAME=VALUE lines that are known only when
# the recipe runs.
synth_ref = TMPDIR=/tmp $(SYNTH_BIN) ref --top $(2) -F $(1) \
	$(foreach p,$(3),-G$(p)) $(if $(8),$$(sed 's/^/-G/' $(8))) $(foreach d,$(4),-D$(d)) \
	$(foreach l,$(5),--lib $(l)) $(foreach b,$(7),--blackbox $(b)) -o $(6)

# LAYOUT
PNR_EXE = $(shell command -v $(PNR_BIN))
PNR_FLOW_VARS = OPENROAD_EXE=$(PNR_EXE)

# EQUIVALENCE
# The checker refuses inputs in its own working folder, so they sit one
# level below it, and it reads the RAM macros' pins from the reference's
# list of boxes. Only exit 0 is a pass. The proofs run JOBS at a time, with
# EQUIV_THREADS threads each.
EQUIV_THREADS ?= 2

equiv_head = echo "verilog_design1_top: '$(2)'"; \
	echo "verilog_design2_top: '$(2)'"; \
	echo "liberty_files: [$(subst $(space),$(comma) ,$(strip $(3)))]"; \
	echo "mode: replace"; \
	echo "clock: ['clk']"; \
	echo "reset: {$(4): 0}"; \
	echo "reset_cycles: 4"; \
	echo "controls: plain"; \
	echo "report_json: report.json"; \
	echo "log_file: equiv.log"; \
	echo "threads: $(EQUIV_THREADS)"

# $(call equiv_run,folder,top,libraries,reset): proves in/net.v against the
# RTL reference in/ref.v. The synthesis stages describe the whole flat design
# and name ports that a unit lacks, so they cannot guide a unit's proof and
# none is given.
equiv_run = cd $(1) && { \
	echo "input_paths:"; \
	echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	$(equiv_head); \
	echo "golden_x: free"; \
	echo "coarse_cells: true"; \
	echo "budget_wall_s: 900"; \
	} > job.yaml && $(EQUIV_BIN) --config job.yaml

# $(call equiv_gates_run,folder,top,libraries,reset): proves the routed
# netlist in/net.v against the synthesized netlist in/golden.v.
equiv_gates_run = cd $(1) && { \
	echo "input_paths:"; \
	echo "  - ['in/golden.v', 'in/ref.v.boxes']"; \
	echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	$(equiv_head); \
	echo "budget_wall_s: 1800"; \
	} > job.yaml && $(EQUIV_BIN) --config job.yaml
comma := ,
space := $(subst ,, )
