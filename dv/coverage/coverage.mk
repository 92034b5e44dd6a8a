# LINE AND BRANCH COVERAGE
COV_DIR      := $(BUILD)/coverage
COV_OBJ      := $(COV_DIR)/obj
COV_RUN      := $(COV_DIR)/run
COV_MAX_LINE := 512
COV_TIMEOUT  := 1800
COV_SOURCES  := dv/coverage/coverpoints.sv
COV_FLAGS    := --cc --exe --main --timing --assert --coverage-line --coverage-user \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb -GMAX_LINE=$(COV_MAX_LINE)

# The model is built by one make run. The RTL, the checkers and the C
# model are compiled at COV_OPT. The testbench's initial process, with every
# test task inlined into it, is one C++ coroutine of about 38 MB, which
# took over 54 CPU minutes at -O1 and 242 s at -O0. It sequences the tests
# and runs rarely, so any generated file over COV_BIG is compiled at -O0 by
# a target-specific setting, and started first. Such a file reads the
# precompiled header's source, because the header is compiled at COV_OPT.
COV_OPT := -O1
COV_BIG := 8M

# Line points are counted for the RTL alone (coverage.vlt).
COV_CONTROL := dv/coverage/coverage.vlt

# One seed of each test, the first in the list that is not a known failure,
# and the further seeds named here. When the regression has run, its longest
# tests start first. random_shift_small 701 draws single-plane formats only,
# so 702 is needed for c_shift_rounded. The first seeds of the overlay tests
# leave out ROT 0 without mirror, which random_overlay_small 812 takes. 814
# takes ROT 0 and ROT 90 with mirror, which the others reach only through
# their random draws, and the BT.2020 limited matrix.
COV_KNOWN := dv/tests/known_fail.list
COV_MORE_SEEDS := random_shift_small:702 random_overlay_small:812 random_overlay_small:814
COV_TESTS = awk -v more="$(COV_MORE_SEEDS)" \
	'BEGIN {n = split(more, names, " "); for (i = 1; i <= n; i++) wanted[names[i]] = 1} \
	 FILENAME == "$(COV_KNOWN)" {known[$$1 " " $$2] = 1; next} \
	 $$3 == $(COV_MAX_LINE) && $$1 !~ /\// && !(($$1 " " $$2) in known) \
	 && (!seen[$$1]++ || ($$1 ":" $$2) in wanted) {print $$1, $$2}' \
	$(COV_KNOWN) $(REGRESS_LIST)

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
	@rm -rf $(COV_RUN) $(COV_OBJ)
	@mkdir -p $(COV_RUN)
	@start=$$SECONDS; \
	verilator $(COV_FLAGS) $(COV_CONTROL) $(foreach f,$(RTL_F) $(CHK_F) $(TB_F),-F $(f)) $(COV_SOURCES) \
	  $(MODEL_SRCS) --Mdir $(COV_OBJ) -j $(JOBS) -o Vtb > $(COV_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(COV_DIR)/build.log; exit 1; }; \
	big=$$(cd $(COV_OBJ) && find . -maxdepth 1 -name 'Vtb*.cpp' -size +$(COV_BIG) | sed 's#^\./##; s#\.cpp$$#.o#'); \
	for object in $$big; do echo "$$object: private override OPT_FAST := -O0"; \
	  echo "$$object: private override VK_PCH_I_FAST := -include Vtb__pch.h"; done > $(COV_OBJ)/sequencing.mk; \
	$(MAKE) -C $(COV_OBJ) -f Vtb.mk -f sequencing.mk -j $(JOBS) OPT_FAST=$(COV_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(COV_OPT) \
	  $$big Vtb >> $(COV_DIR)/build.log 2>&1 || { tail -n 40 $(COV_DIR)/build.log; exit 1; }; \
	echo "coverage: testbench built in $$((SECONDS - start)) s ($${big:-no file} at -O0)"
	@$(COV_TESTS) > $(COV_RUN)/listed
	@cat $(BUILD)/regress/*.result > $(COV_RUN)/regress_times 2> /dev/null; \
	awk 'FILENAME == ARGV[1] {secs[$$2 " " $$3] = $$4 + 0; next} {print secs[$$1 " " $$2] + 0, $$0}' \
	  $(COV_RUN)/regress_times $(COV_RUN)/listed | sort -s -k1,1nr | cut -d' ' -f2- > $(COV_RUN)/tests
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
