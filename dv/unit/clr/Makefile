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

# Every seed runs in both builds, with and without the overlay, even after
# one fails, so a single run reports them all.
OVERLAYS := 1 0

# SIMULATOR, EVERY SEED
test:
	@mkdir -p $(BUILD)
	@status=0; for s in $(SEEDS); do for o in $(OVERLAYS); do \
	  log=$(BUILD)/sim_seed$$s$$([ $$o = 0 ] && echo _no_overlay).log; \
	  if (cd $(BUILD) && $(call sim_run,$(CURDIR)/files.f,$(MODEL_SOURCES),tb_clr,$$s,OVERLAY=$$o,+seed=$$s,ajg_clr)) \
	      > $$log 2>&1 && grep -q '^PASS' $$log; then \
	    echo "clr OVERLAY=$$o $$(grep -m1 '^seed' $$log)"; \
	  else \
	    grep -E '^FIRST|^seed|^table port|^corners|^blend|^mismatches|^FAIL' $$log || tail -20 $$log; \
	    echo "clr OVERLAY=$$o seed $$s: FAIL, log in $$log"; status=1; \
	  fi; \
	done; done; exit $$status

# VERILATOR BUILD, EVERY SEED
verilate:
	@mkdir -p $(BUILD)
	@set -e; for o in $(OVERLAYS); do \
	  verilator --binary --timing --assert -Wno-fatal -j $(JOBS) --top-module tb_clr -GOVERLAY=$$o \
	    -F $(CURDIR)/files.f $(MODEL_SOURCES) -Mdir $(BUILD)/verilator_overlay$$o -o tb_clr \
	    > $(BUILD)/verilator_build_overlay$$o.log 2>&1 \
	    || { tail -20 $(BUILD)/verilator_build_overlay$$o.log; exit 1; }; \
	done
	@status=0; for s in $(SEEDS); do for o in $(OVERLAYS); do \
	  log=$(BUILD)/verilator_seed$$s$$([ $$o = 0 ] && echo _no_overlay).log; \
	  if $(BUILD)/verilator_overlay$$o/tb_clr +seed=$$s +verilator+seed+$$s +verilator+rand+reset+2 +verilator+error+limit+1000 > $$log 2>&1 \
	      && grep -q '^PASS' $$log; then \
	    echo "clr OVERLAY=$$o $$(grep -m1 '^seed' $$log)"; \
	  else \
	    grep -E '^FIRST|^seed|^table port|^corners|^blend|^mismatches|^FAIL' $$log || tail -20 $$log; \
	    echo "clr OVERLAY=$$o seed $$s: FAIL, log in $$log"; status=1; \
	  fi; \
	done; done; exit $$status
