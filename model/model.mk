MODEL_SRCS    := model/ajg_model.c model/ajg_mem.c
MODEL_HEADERS := model/ajg_model.h sw/ajg_regs.h
MODEL_BIN     := model/ajg_ref
MODEL_BUILD   := build/model
MODEL_CFLAGS  := -O2 -Wall -Wextra

MODEL_CHECKS := $(MODEL_BUILD)/model_check $(MODEL_BUILD)/csc_check

$(MODEL_BIN): model/ajg_ref.c $(MODEL_SRCS) $(MODEL_HEADERS)
	$(CC) $(MODEL_CFLAGS) -o $@ model/ajg_ref.c $(MODEL_SRCS)

$(MODEL_BUILD)/%: model/tests/%.c $(MODEL_SRCS) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CFLAGS) -o $@ $< $(MODEL_SRCS) -lm

# Every check runs even after one fails, so a single run reports them all.
.PHONY: model-check
model-check: $(MODEL_BIN) $(MODEL_CHECKS)
	@status=0; \
	for check in $(MODEL_CHECKS); do $$check || status=1; done; \
	AJG_REF=$(abspath $(MODEL_BIN)) TMPDIR=$(abspath $(MODEL_BUILD)) bash model/tests/ffmpeg_check.sh || status=1; \
	crc=$$(./$(MODEL_BIN) --fmt p010 --layout linear --rot 270 --mirror --src 1080x1920 --crc) || status=1; \
	if echo "$$crc" | grep -Eqx '[0-9a-f]{8}'; then \
	    echo "ajg_ref: p010 1080x1920 rot 270 mirror, CRC $$crc"; \
	else \
	    echo "ajg_ref: FAIL, no CRC from the p010 command line"; status=1; \
	fi; \
	exit $$status
