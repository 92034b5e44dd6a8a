ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/trd
SEEDS ?= 1 2 3

include $(ROOT)/tools/tools.mk

.PHONY: test test-full test-macros verilate

# SIMULATOR, EVERY SEED
test:
	@mkdir -p $(BUILD)
	@set -e; for s in $(SEEDS); do \
	  log=$(BUILD)/sim_seed$$s.log; \
	  $(call sim_run,$(CURDIR)/files.f,,tb,$$s,,+seed=$$s,ajg_trd) > $$log 2>&1 \
	    || { tail -20 $$log; exit 1; }; \
	  grep -q '^PASS' $$log || { tail -20 $$log; exit 1; }; \
	  grep -m1 '^PASS' $$log; \
	done

# FULL LINE LENGTH
test-full:
	@mkdir -p $(BUILD)
	@set -e; for s in $(SEEDS); do \
	  log=$(BUILD)/full_seed$$s.log; \
	  $(call sim_run,$(CURDIR)/files.f,,tb,$$s,MAX_LINE=2160 ITERATIONS=12,+seed=$$s,ajg_trd) \
	    > $$log 2>&1 || { tail -20 $$log; exit 1; }; \
	  grep -q '^PASS' $$log || { tail -20 $$log; exit 1; }; \
	  grep -m1 '^PASS' $$log; \
	done

# MACRO TILING OF THE RAM WRAPPERS
# The FIFO sits in register files, whose model returns X for a word read at
# the edge that writes it, and the banks in 1RW macros.
MACRO_MODELS := $(addprefix $(ROOT)/dv/models/,fakeregfile_32x46.v fakeram7_256x32.v \
	fakeram7_2048x39.v)

test-macros:
	@mkdir -p $(BUILD)
	@set -e; for s in $(SEEDS); do \
	  log=$(BUILD)/macro_seed$$s.log; \
	  $(call sim_run,$(CURDIR)/files.f,+define+AJG_SYNTH_MACROS $(MACRO_MODELS),tb,$$s,,+seed=$$s,ajg_trd) \
	    > $$log 2>&1 || { tail -20 $$log; exit 1; }; \
	  grep -q '^PASS' $$log || { tail -20 $$log; exit 1; }; \
	  grep -m1 '^PASS' $$log; \
	done

# VERILATOR BUILD
verilate:
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -Wno-fatal -F $(CURDIR)/files.f --top-module tb \
	  -Mdir $(BUILD)/obj_dir > $(BUILD)/verilator_build.log 2>&1
	@set -e; for s in $(SEEDS); do $(BUILD)/obj_dir/Vtb +seed=$$s +verilator+seed+$$s | grep -m1 '^PASS'; done
