FORMAL_DIR   := $(ROOT)/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_RUNS  := tbuf:prove tbuf:cover map:ml16 map:ml24 map:ml32 map:ml2160 \
	tbw:prove tbw:cover axr:prove axr:cover

.PHONY: formal

# FORMAL PROOFS
# A run passes only when sby exits with 0 and its status file reads PASS.
# FAIL, UNKNOWN, TIMEOUT, ERROR or a missing status fails the target.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@failed=0; for run in $(FORMAL_RUNS); do \
	  file=$${run%%:*}; task=$${run##*:}; dir=$(FORMAL_BUILD)/$${file}_$$task; \
	  start=$$(date +%s); \
	  (cd $(FORMAL_DIR) && TMPDIR=/tmp sby -f -d $$dir $$file.sby $$task) > $$dir.log 2>&1; \
	  code=$$?; status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); \
	  if [ $$code -eq 0 ] && [ "$$status" = PASS ]; then result=PASS; \
	  else result="FAIL (exit $$code, status $${status:-none})"; failed=1; fi; \
	  echo "formal: $$file $$task $$result in $$(( $$(date +%s) - start )) s"; \
	  if [ "$$result" != PASS ]; then grep -E 'failed assertion|ERROR|unreached' $$dir.log | head -5; fi; \
	done; exit $$failed
