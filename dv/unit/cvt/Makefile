ROOT   := $(abspath ../../..)
BUILD  := $(ROOT)/build/cvt
SEEDS  ?= 1 2 3

include $(ROOT)/tools/tools.mk

# The mutant runner's copies link tools/ back to the tree and carry no model,
# so the model is found beside the real tools/.
MODEL_DIR     := $(realpath $(ROOT)/tools/..)/model
MODEL_SOURCES := $(MODEL_DIR)/ajg_model.c $(MODEL_DIR)/ajg_mem.c $(MODEL_DIR)/ajg_color.c $(MODEL_DIR)/ajg_comp.c

.PHONY: test verilate

# SIMULATOR, EVERY SEED
test:
	@mkdir -p $(BUILD)
	@set -e; for s in $(SEEDS); do \
	  log=$(BUILD)/sim_seed$$s.log; \
	  (cd $(BUILD) && $(call sim_run,$(CURDIR)/tb_cvt.f,$(MODEL_SOURCES),tb_cvt,$$s,,+seed=$$s,ajg_cvt)) \
	    > $$log 2>&1 || { tail -20 $$log; exit 1; }; \
	  grep -q '^PASS' $$log || { tail -20 $$log; exit 1; }; \
	  echo "cvt $$(grep -m1 "^seed" $$log)"; \
	done

# VERILATOR BUILD, EVERY SEED
verilate:
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert --top-module tb_cvt -F $(CURDIR)/tb_cvt.f $(MODEL_SOURCES) \
	  -Mdir $(BUILD)/verilator -o tb_cvt > $(BUILD)/verilator_build.log 2>&1
	@set -e; for s in $(SEEDS); do \
	  log=$(BUILD)/verilator_seed$$s.log; \
	  $(BUILD)/verilator/tb_cvt +seed=$$s +verilator+seed+$$s +verilator+rand+reset+2 > $$log 2>&1 \
	    || { tail -20 $$log; exit 1; }; \
	  grep -q '^PASS' $$log || { tail -20 $$log; exit 1; }; \
	  echo "cvt $$(grep -m1 "^seed" $$log)"; \
	done
