ROOT   := $(abspath ../../..)
BUILD  := $(ROOT)/build/cvt
SEEDS  ?= 1 2 3
# Both builds of the converter, with and without the un-premultiply
UNPREMULTS ?= 1 0

include $(ROOT)/tools/tools.mk

# The mutant runner's copies link tools/ back to the tree and carry no model,
# so the model is found beside the real tools/.
MODEL_DIR     := $(realpath $(ROOT)/tools/..)/model
MODEL_SOURCES := $(MODEL_DIR)/ajg_model.c $(MODEL_DIR)/ajg_mem.c $(MODEL_DIR)/ajg_color.c $(MODEL_DIR)/ajg_comp.c

.PHONY: test verilate

# SIMULATOR, EVERY SEED AND BUILD
# A seed's log holds the runs of both builds, because the mutant runner reads
# sim_seedN.log alone.
test:
	@mkdir -p $(BUILD)
	@set -e; for s in $(SEEDS); do \
	  rm -f $(BUILD)/sim_seed$$s.log; \
	  for u in $(UNPREMULTS); do \
	    log=$(BUILD)/sim_seed$${s}_unpremult$$u.log; status=0; \
	    (cd $(BUILD) && $(call sim_run,$(CURDIR)/tb_cvt.f,$(MODEL_SOURCES),tb_cvt,$$s,UNPREMULT=$$u,+seed=$$s,ajg_cvt)) \
	      > $$log 2>&1 || status=1; \
	    cat $$log >> $(BUILD)/sim_seed$$s.log; \
	    [ $$status -eq 0 ] && grep -q '^PASS' $$log || { tail -20 $$log; exit 1; }; \
	    echo "cvt UNPREMULT=$$u $$(grep -m1 "^seed" $$log)"; \
	  done; \
	done

# VERILATOR BUILD, EVERY SEED AND BUILD
verilate:
	@mkdir -p $(BUILD)
	@set -e; for u in $(UNPREMULTS); do \
	  verilator --binary --timing --assert --top-module tb_cvt -GUNPREMULT=$$u -F $(CURDIR)/tb_cvt.f $(MODEL_SOURCES) \
	    -Mdir $(BUILD)/verilator_unpremult$$u -o tb_cvt > $(BUILD)/verilator_build_unpremult$$u.log 2>&1 \
	    || { tail -20 $(BUILD)/verilator_build_unpremult$$u.log; exit 1; }; \
	  for s in $(SEEDS); do \
	    log=$(BUILD)/verilator_seed$${s}_unpremult$$u.log; \
	    $(BUILD)/verilator_unpremult$$u/tb_cvt +seed=$$s +verilator+seed+$$s +verilator+rand+reset+2 > $$log 2>&1 \
	      || { tail -20 $$log; exit 1; }; \
	    grep -q '^PASS' $$log || { tail -20 $$log; exit 1; }; \
	    echo "cvt UNPREMULT=$$u $$(grep -m1 "^seed" $$log)"; \
	  done; \
	done
