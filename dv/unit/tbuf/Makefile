ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/tbuf
SEEDS ?= 1 2 3

include $(ROOT)/tools/tools.mk

.PHONY: test test-macros verilate

# SIMULATOR, EVERY SEED
test:
	@mkdir -p $(BUILD)
	@set -e; for s in $(SEEDS); do \
	  log=$(BUILD)/sim_seed$$s.log; \
	  $(call sim_run,$(CURDIR)/files.f,,tb,$$s,,+seed=$$s,ajg_tbuf) > $$log 2>&1 \
	    || { tail -20 $$log; exit 1; }; \
	  grep -q '^PASS' $$log || { tail -20 $$log; exit 1; }; \
	  grep -m1 '^PASS' $$log; \
	done

# MACRO TILING OF THE RAM WRAPPER AT FULL LINE LENGTH
test-macros:
	@mkdir -p $(BUILD)
	@set -e; for s in $(SEEDS); do \
	  log=$(BUILD)/macro_seed$$s.log; \
	  $(call sim_run,$(CURDIR)/files.f,+define+AJG_SYNTH_MACROS $(ROOT)/dv/models/fakeram7_2048x39.v,tb,$$s,MAX_LINE=2160,+seed=$$s,ajg_tbuf) \
	    > $$log 2>&1 || { tail -20 $$log; exit 1; }; \
	  grep -q '^PASS' $$log || { tail -20 $$log; exit 1; }; \
	  grep -m1 '^PASS' $$log; \
	done

# VERILATOR BUILD
verilate:
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -Wno-fatal -F $(CURDIR)/files.f --top-module tb \
	  -Mdir $(BUILD)/obj_dir > $(BUILD)/verilator_build.log 2>&1
	@set -e; for s in $(SEEDS); do $(BUILD)/obj_dir/Vtb +seed=$$s | grep -m1 '^PASS'; done
