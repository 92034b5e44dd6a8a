# Ajuga-DPU build and test entry points

SHELL := /bin/bash
ROOT  := $(abspath .)
BUILD := $(ROOT)/build
JOBS  ?= $(shell nproc)

include tools/tools.mk
include model/model.mk
include syn/syn.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk
include formal/formal.mk

RTL_F := rtl/ajg.f
CHK_F := rtl/checkers/ajg_chk.f
TB_F  := dv/tb.f
REGRESS_LIST := dv/tests/regress.list
EYE_LIST     := dv/tests/eye.list

TEST ?= rot90_small
SEED ?= 1
LIST_MAX_LINE := $(shell awk -v t=$(TEST) '$$1 == t {print $$3; exit}' $(REGRESS_LIST) $(EYE_LIST) 2>/dev/null)
MAX_LINE ?= $(if $(LIST_MAX_LINE),$(LIST_MAX_LINE),512)
# A test listed as ovl0/NAME runs NAME on the block built with OVERLAY = 0
TEST_NAME := $(notdir $(TEST))
OVERLAY ?= $(if $(filter ovl0/%,$(TEST)),0,1)
PLUSARGS ?=

# Shipped builds, as MAX_LINE:OVERLAY
LINT_BUILDS := 2160:1 512:1 512:0

.PHONY: all check tool-check lint elab test unit regress eye model model-check clean

all: check

# CI CHECKS
# The proofs run on their own before the tests, longest first, because their
# time-out counts wall time and sharing the cores with the tests could run
# one out.
# Every check runs even after another has failed, and the target fails if
# any did.
CHECK_STAGES := lint elab model-check formal regress coverage mutants

check:
	@start=$$SECONDS; failed=""; \
	for stage in $(CHECK_STAGES); do \
	  begin=$$SECONDS; \
	  $(MAKE) --no-print-directory $$stage || failed="$$failed $$stage"; \
	  echo "check: $$stage in $$((SECONDS - begin)) s"; \
	done; \
	echo "check: every stage in $$((SECONDS - start)) s"; \
	if [ -n "$$failed" ]; then echo "check: FAIL$$failed"; exit 1; fi; \
	echo "check: PASS"

# SIGN-OFF
# Outside CI: the full-size frames, the larger proofs and the equivalence
# proofs of the mutant rows. Every part runs even after another has failed.
SIGNOFF_STAGES := eye formal-signoff mutant-proofs

.PHONY: signoff
signoff:
	@start=$$SECONDS; failed=""; \
	for stage in $(SIGNOFF_STAGES); do \
	  begin=$$SECONDS; \
	  $(MAKE) --no-print-directory $$stage || failed="$$failed $$stage"; \
	  echo "signoff: $$stage in $$((SECONDS - begin)) s"; \
	done; \
	echo "signoff: every part in $$((SECONDS - start)) s"; \
	if [ -n "$$failed" ]; then echo "signoff: FAIL$$failed"; exit 1; fi; \
	echo "signoff: PASS"

# TOOLS
tool-check:
	@$(tool_versions)

# LINT
# The formatter exits 0 on a missing file or a syntax error and prints a
# message instead, so a file passes only with a clean exit and no output.
lint:
	@set -e; status=0; \
	command -v verible-verilog-format > /dev/null \
	  || { echo "lint: verible-verilog-format not found"; exit 1; }; \
	echo "lint: verible-verilog-format rtl/*.v rtl/include/*.vh"; \
	for f in rtl/*.v rtl/include/*.vh; do \
	  if ! msg=$$(verible-verilog-format --verify "$$f" 2>&1) || [ -n "$$msg" ]; then \
	    echo "lint: not formatted or not parsed: $$f"; printf '%s\n' "$$msg" | head -n 5; status=1; \
	  fi; \
	done; \
	for b in $(LINT_BUILDS); do n=$${b%:*}; o=$${b#*:}; \
	  echo "lint: verilator MAX_LINE=$$n OVERLAY=$$o"; \
	  verilator --lint-only -Wall -F $(RTL_F) --top-module ajg_top -GMAX_LINE=$$n -GOVERLAY=$$o; \
	  echo "lint: slang MAX_LINE=$$n OVERLAY=$$o"; \
	  slang -q -F $(RTL_F) --top ajg_top -G MAX_LINE=$$n -G OVERLAY=$$o; \
	done; \
	exit $$status

# ELABORATION
elab:
	@set -e; mkdir -p $(BUILD)/elab; for b in $(LINT_BUILDS); do n=$${b%:*}; o=$${b#*:}; \
	  log=$(BUILD)/elab/elab_$${n}_$$o.log; \
	  echo "elab: MAX_LINE=$$n OVERLAY=$$o"; \
	  $(call elab_run,$(RTL_F),ajg_top,MAX_LINE=$$n OVERLAY=$$o) > $$log 2>&1 \
	    || { cat $$log; exit 1; }; \
	  if grep -E '^(Warning|Error)' $$log; then exit 1; fi; \
	done

# SIMULATION
test: $(MODEL_SRCS)
	@mkdir -p $(BUILD)/sim
	$(call sim_run,$(RTL_F) $(CHK_F) $(TB_F),$(MODEL_SRCS),tb,$(SEED),MAX_LINE=$(MAX_LINE) OVERLAY=$(OVERLAY),+TEST=$(TEST_NAME) +SEED=$(SEED) $(PLUSARGS))

unit:
	@$(MAKE) -s -C dv/unit/$(UNIT) test SEEDS="$(SEED)" && echo "PASS $(UNIT)"

regress:
	@scripts/regress.sh $(REGRESS_LIST) $(JOBS)

# Full-size frames for sign-off, outside CI
eye:
	@scripts/regress.sh $(EYE_LIST) $(JOBS)

model: $(MODEL_BIN)

clean:
	rm -rf $(BUILD) $(MODEL_BIN)
