FORMAL_DIR   := $(ROOT)/formal
FORMAL_BUILD := $(BUILD)/formal
# Each run of CI at the smallest size that reaches every case it names,
# longest first, so that the scatter proofs never start last
FORMAL_RUNS  := tbw:prove_planar_overlay_rot0 tbw:prove_planar_overlay_rot90 tbw:prove_planar \
	tbw:prove cfg:prove axr:prove tbw:cover_planar tbw:cover axr:cover cfg:cover tbuf:prove dec:prove \
	dec:cover tbuf:cover clr:prove clr:cover map:ml16 map:ml72
# The same proofs at larger sizes, for sign-off
FORMAL_SIGNOFF_RUNS := map:ml24 map:ml32 map:ml512 map:ml2160

formal_results = $(foreach run,$(1),$(FORMAL_BUILD)/$(subst :,_,$(run)).result)

.PHONY: formal formal-signoff

# FORMAL PROOFS
# The runs go in parallel. A run passes only when sby exits with 0 and its
# status file reads PASS. FAIL, UNKNOWN, TIMEOUT, ERROR or a missing status
# fails the target.
# $(call formal_batch,target,runs)
formal_batch = mkdir -p $(FORMAL_BUILD) && rm -f $(call formal_results,$(2)); \
	start=$$SECONDS; $(MAKE) --no-print-directory -k -j $(JOBS) $(call formal_results,$(2)) || true; \
	failed=0; for run in $(call formal_results,$(2)); do \
	  if [ -f $$run ]; then cat $$run; else echo "$(1): $$run missing"; failed=1; fi; \
	  grep -q ' PASS in ' $$run 2>/dev/null || failed=1; \
	done; echo "$(1): $(words $(2)) runs in $$((SECONDS - start)) s"; exit $$failed

formal:
	@$(call formal_batch,formal,$(FORMAL_RUNS))

formal-signoff:
	@$(call formal_batch,formal-signoff,$(FORMAL_SIGNOFF_RUNS))

# File and task come from the result name, as file_task.
$(FORMAL_BUILD)/%.result:
	@file=$$(echo $* | cut -d_ -f1); task=$$(echo $* | cut -d_ -f2-); dir=$(FORMAL_BUILD)/$*; \
	start=$$(date +%s); \
	(cd $(FORMAL_DIR) && TMPDIR=/tmp sby -f -d $$dir $$file.sby $$task) > $$dir.log 2>&1; \
	code=$$?; status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); \
	if [ $$code -eq 0 ] && [ "$$status" = PASS ]; then result=PASS; \
	else result="FAIL (exit $$code, status $${status:-none})"; fi; \
	{ echo "formal: $$file $$task $$result in $$(( $$(date +%s) - start )) s"; \
	  if [ "$$result" != PASS ]; then grep -E 'failed assertion|ERROR|unreached' $$dir.log | head -5; fi; \
	} > $@
