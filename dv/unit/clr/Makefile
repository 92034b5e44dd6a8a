ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/clr
SEEDS ?= 1 2 3
JOBS  ?= $(shell nproc)

include $(ROOT)/tools/tools.mk

# The mutant runner's copies link tools/ back to the tree and carry no model,
# so the model is found beside the real tools/.
MODEL_ROOT := $(realpath $(ROOT)/tools/..)
include $(MODEL_ROOT)/model/model.mk
MODEL_SOURCES := $(addprefix $(MODEL_ROOT)/,$(MODEL_SRCS))

.DEFAULT_GOAL := test
.PHONY: test verilate

# Every seed runs even after one fails, so a single run reports them all.

# SIMULATOR, EVERY SEED
test:
	@mkdir -p $(BUILD)
	@status=0; for s in $(SEEDS); do \
	  log=$(BUILD)/sim_seed$$s.log; \
	  if (cd $(BUILD) && $(call sim_run,$(CURDIR)/files.f,$(MODEL_SOURCES),tb_clr,$$s,,+seed=$$s,ajg_clr)) \
	      > $$log 2>&1 && grep -q '^PASS' $$log; then \
	    echo "clr $$(grep -m1 '^seed' $$log)"; \
	  else \
	    grep -E '^FIRST|^seed|^table port|^corners|^mismatches|^FAIL' $$log || tail -20 $$log; \
	    echo "clr seed $$s: FAIL, log in $$log"; status=1; \
	  fi; \
	done; exit $$status

# VERILATOR BUILD, EVERY SEED
verilate:
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -Wno-fatal -j $(JOBS) --top-module tb_clr -F $(CURDIR)/files.f $(MODEL_SOURCES) \
	  -Mdir $(BUILD)/verilator -o tb_clr > $(BUILD)/verilator_build.log 2>&1 \
	  || { tail -20 $(BUILD)/verilator_build.log; exit 1; }
	@status=0; for s in $(SEEDS); do \
	  log=$(BUILD)/verilator_seed$$s.log; \
	  if $(BUILD)/verilator/tb_clr +seed=$$s +verilator+seed+$$s +verilator+rand+reset+2 +verilator+error+limit+1000 > $$log 2>&1 \
	      && grep -q '^PASS' $$log; then \
	    echo "clr $$(grep -m1 '^seed' $$log)"; \
	  else \
	    grep -E '^FIRST|^seed|^table port|^corners|^mismatches|^FAIL' $$log || tail -20 $$log; \
	    echo "clr seed $$s: FAIL, log in $$log"; status=1; \
	  fi; \
	done; exit $$status
