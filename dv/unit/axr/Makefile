ROOT   := $(abspath ../../..)
BUILD  := $(ROOT)/build/axr
SEEDS  ?= 1 2 3 4 5
CYCLES ?= 40000

include $(ROOT)/tools/tools.mk

.PHONY: test verilate

# SIMULATOR, EVERY SEED
test:
	@mkdir -p $(BUILD)
	@set -e; for s in $(SEEDS); do \
	  log=$(BUILD)/sim_seed$$s.log; \
	  (cd $(BUILD) && $(call sim_run,$(CURDIR)/tb_axr.f,,tb_axr,$$s,,+seed=$$s +cycles=$(CYCLES),ajg_axr)) \
	    > $$log 2>&1 || { tail -20 $$log; exit 1; }; \
	  grep -q '^PASS' $$log || { tail -20 $$log; exit 1; }; \
	  echo "axr $$(grep -m1 "^seed" $$log)"; \
	done

# VERILATOR BUILD, EVERY SEED
verilate:
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert --top-module tb_axr -F $(CURDIR)/tb_axr.f \
	  -Mdir $(BUILD)/verilator -o tb_axr > $(BUILD)/verilator_build.log 2>&1
	@set -e; for s in $(SEEDS); do \
	  log=$(BUILD)/verilator_seed$$s.log; \
	  $(BUILD)/verilator/tb_axr +seed=$$s +cycles=$(CYCLES) > $$log 2>&1 || { tail -20 $$log; exit 1; }; \
	  grep -q '^PASS' $$log || { tail -20 $$log; exit 1; }; \
	  echo "axr $$(grep -m1 "^seed" $$log)"; \
	done
