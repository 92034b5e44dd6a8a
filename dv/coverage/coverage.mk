# LINE AND BRANCH COVERAGE
COV_DIR      := $(BUILD)/coverage
COV_OBJ      := $(COV_DIR)/obj
COV_RUN      := $(COV_DIR)/run
COV_MAX_LINE := 512
COV_TIMEOUT  := 1800
COV_SOURCES  := dv/coverage/coverpoints.sv
COV_KNOWN    := dv/tests/known_fail.list
COV_FLAGS    := --binary --timing --assert --coverage-line --coverage-user \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb -GMAX_LINE=$(COV_MAX_LINE) \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
# The C++ of the test library compiles for many minutes when optimized, while
# the short tests run nearly as fast unoptimized, so the build uses -O0.

# A test passes when it exits 0 and prints its PASS line. The known failures
# are left out, because every test of the run must pass.
cov_run_one = start=$$SECONDS; \
	timeout $(COV_TIMEOUT) $(COV_OBJ)/Vtb +TEST=$$0 +SEED=$$1 +verilator+coverage+file+$$0_$$1.dat \
	  > $$0_$$1.log 2>&1; \
	status=$$?; verdict=FAIL; \
	if [ $$status -eq 0 ] && grep -qx "PASS $$0" $$0_$$1.log; then verdict=PASS; fi; \
	echo "$$verdict $$0 $$1 $$((SECONDS - start))s" > $$0_$$1.result

.PHONY: coverage

coverage: $(MODEL_SRCS)
	@rm -rf $(COV_RUN)
	@mkdir -p $(COV_RUN)
	@start=$$SECONDS; \
	verilator $(COV_FLAGS) $(foreach f,$(RTL_F) $(CHK_F) $(TB_F),-F $(f)) $(COV_SOURCES) $(MODEL_SRCS) \
	  --Mdir $(COV_OBJ) -j $(JOBS) -o Vtb > $(COV_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(COV_DIR)/build.log; exit 1; }; \
	echo "coverage: testbench built in $$((SECONDS - start)) s"
	@awk 'FILENAME == "$(COV_KNOWN)" {known[$$1 " " $$2] = 1; next} \
	  $$3 == $(COV_MAX_LINE) && $$1 !~ /\// && !(($$1 " " $$2) in known) {print $$1, $$2}' \
	  $(COV_KNOWN) $(REGRESS_LIST) > $(COV_RUN)/tests
	@start=$$SECONDS; \
	cd $(COV_RUN) && xargs -P $(JOBS) -L 1 bash -c '$(cov_run_one)' < tests; \
	echo "coverage: $$(wc -l < tests) tests run in $$((SECONDS - start)) s"
	@cat $(COV_RUN)/*.result 2>/dev/null | sort -k2 > $(COV_RUN)/results
	@verilator_coverage --write $(COV_DIR)/merged.dat $(COV_RUN)/*.dat > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; exit 1; }
	@python3 dv/coverage/summary.py --data $(COV_DIR)/merged.dat --files $(RTL_F) \
	  --exclusions dv/coverage/exclusions.txt --cover-source $(COV_SOURCES) \
	  --cover-waivers dv/coverage/cover_waivers.txt \
	  --tests $(COV_RUN)/tests --results $(COV_RUN)/results > $(COV_DIR)/summary.txt; \
	status=$$?; cat $(COV_DIR)/summary.txt; exit $$status
