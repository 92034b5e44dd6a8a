MODEL_SRCS    := model/ajg_model.c model/ajg_mem.c model/ajg_color.c model/ajg_comp.c
MODEL_HEADERS := model/ajg_model.h sw/ajg_regs.h

# Table loaders for the command line and the checks, kept out of the DPI sources
MODEL_TABLES  := model/ajg_tables.c model/ajg_tables.h
MODEL_BIN     := model/ajg_ref
MODEL_BUILD   := $(BUILD)/model
MODEL_CFLAGS  := -O2 -Wall -Wextra

MODEL_CHECKS := $(MODEL_BUILD)/model_check $(MODEL_BUILD)/csc_check $(MODEL_BUILD)/shift_check \
                $(MODEL_BUILD)/blend_check $(MODEL_BUILD)/overlay_check $(MODEL_BUILD)/comp_check
MODEL_COLOR  := $(MODEL_BUILD)/color_check $(MODEL_BUILD)/lut3d_check
MODEL_CASES  := dv/tests/cases
MODEL_CUBES  := $(wildcard $(MODEL_CASES)/lut3d_*.cube)

$(MODEL_BIN): model/ajg_ref.c $(MODEL_SRCS) $(MODEL_HEADERS) $(MODEL_TABLES)
	$(CC) $(MODEL_CFLAGS) -o $@ model/ajg_ref.c $(MODEL_SRCS) model/ajg_tables.c -lm

$(MODEL_BUILD)/%: model/tests/%.c $(MODEL_SRCS) $(MODEL_HEADERS) $(MODEL_TABLES)
	@mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CFLAGS) -o $@ $< $(MODEL_SRCS) model/ajg_tables.c -lm

# Every check runs even after one fails, so a single run reports them all.
.PHONY: model-check
model-check: $(MODEL_BIN) $(MODEL_CHECKS) $(MODEL_COLOR)
	@status=0; \
	for check in $(MODEL_CHECKS); do $$check || status=1; done; \
	AJG_REF=$(abspath $(MODEL_BIN)) TMPDIR=$(abspath $(MODEL_BUILD)) bash model/tests/ffmpeg_check.sh || status=1; \
	$(MODEL_BUILD)/color_check $(MODEL_CASES) || status=1; \
	if [ -z "$(MODEL_CUBES)" ]; then echo "lut3d_check: FAIL, no .cube tables in $(MODEL_CASES)"; status=1; fi; \
	$(MODEL_BUILD)/lut3d_check $(MODEL_CUBES) || status=1; \
	LUT3D_CHECK=$(abspath $(MODEL_BUILD)/lut3d_check) TMPDIR=$(abspath $(MODEL_BUILD)) \
	    bash model/tests/lut3d_ffmpeg.sh || status=1; \
	crc=$$($(MODEL_BIN) --fmt argb8888 --layout tile32 --rot 90 --src 64x48 \
	    --degamma srgb --regamma gamma24 --lut3d $(MODEL_CASES)/lut3d_grade.cube --crc) || status=1; \
	if echo "$$crc" | grep -Eqx '[0-9a-f]{8}'; then \
	    echo "ajg_ref: argb8888 64x48 rot 90 with every color stage, CRC $$crc"; \
	else \
	    echo "ajg_ref: FAIL, no CRC from the color command line"; status=1; \
	fi; \
	plain=$$($(MODEL_BIN) --fmt rgb565 --rot 180 --src 40x30 --crc); \
	same=$$($(MODEL_BIN) --fmt rgb565 --rot 180 --src 40x30 --degamma identity --regamma identity \
	    --lut3d $(MODEL_CASES)/lut3d_identity.cube --crc); \
	if [ -n "$$plain" ] && [ "$$plain" = "$$same" ]; then \
	    echo "ajg_ref: identity tables on every stage keep CRC $$plain"; \
	else \
	    echo "ajg_ref: FAIL, identity tables change CRC $$plain to $$same"; status=1; \
	fi; \
	crc=$$($(MODEL_BIN) --fmt p010 --layout linear --rot 270 --mirror --src 1080x1920 --crc) || status=1; \
	if echo "$$crc" | grep -Eqx '[0-9a-f]{8}'; then \
	    echo "ajg_ref: p010 1080x1920 rot 270 mirror, CRC $$crc"; \
	else \
	    echo "ajg_ref: FAIL, no CRC from the p010 command line"; status=1; \
	fi; \
	crc=$$($(MODEL_BIN) --fmt nv12 --layout tile32 --rot 90 --mirror --src 40x30 --crop-origin 9,8 \
	    --shift 7,-5 --shift-max 8 --crc); \
	moved=$$($(MODEL_BIN) --fmt nv12 --layout tile32 --rot 90 --mirror --src 40x30 --crop-origin 15,4 --crc); \
	if [ -n "$$crc" ] && [ "$$crc" = "$$moved" ]; then \
	    echo "ajg_ref: nv12 shift (7, -5) latches (6, -4) and moves the crop, CRC $$crc"; \
	else \
	    echo "ajg_ref: FAIL, nv12 shift (7, -5) gives CRC $$crc, the moved crop $$moved"; status=1; \
	fi; \
	printf '6 -4\n%.0s' 1 2 3 4 5 6 > $(MODEL_BUILD)/shift_constant.txt; \
	listed=$$($(MODEL_BIN) --fmt nv12 --layout tile32 --rot 90 --mirror --src 40x30 --crop-origin 9,8 \
	    --shift-list $(MODEL_BUILD)/shift_constant.txt --shift-max 8 --crc); \
	if [ -n "$$listed" ] && [ "$$listed" = "$$moved" ]; then \
	    echo "ajg_ref: a shift list of one value equals the constant shift"; \
	else \
	    echo "ajg_ref: FAIL, constant shift list gives CRC $$listed, the moved crop $$moved"; status=1; \
	fi; \
	printf '%s\n' '-64 64' '63 -63' '0 0' '-1 17' > $(MODEL_BUILD)/shift_bands.txt; \
	crc=$$($(MODEL_BIN) --fmt argb8888 --layout tile32 --rot 270 --src 56x64 \
	    --shift-list $(MODEL_BUILD)/shift_bands.txt --crc) || status=1; \
	if echo "$$crc" | grep -Eqx '[0-9a-f]{8}'; then \
	    echo "ajg_ref: argb8888 56x64 rot 270 with a shift list, CRC $$crc"; \
	else \
	    echo "ajg_ref: FAIL, no CRC from the shift list command line"; status=1; \
	fi; \
	plain=$$($(MODEL_BIN) --fmt argb8888 --layout tile32 --rot 90 --src 48x64 --degamma srgb --regamma srgb --crc); \
	clear=$$($(MODEL_BIN) --fmt argb8888 --layout tile32 --rot 90 --src 48x64 --degamma srgb --regamma srgb \
	    --ovl-rect 0,0,64,48 --ovl-fmt argb2101010 --ovl-alpha 0 --premult --crc); \
	if [ -n "$$plain" ] && [ "$$plain" = "$$clear" ]; then \
	    echo "ajg_ref: an overlay at plane alpha 0 keeps CRC $$plain"; \
	else \
	    echo "ajg_ref: FAIL, plane alpha 0 changes CRC $$plain to $$clear"; status=1; \
	fi; \
	crc=$$($(MODEL_BIN) --fmt nv12 --layout tile32 --rot 270 --mirror --src 40x64 --csc 1 \
	    --degamma srgb --regamma srgb --ovl-rect 5,3,50,31 --ovl-fmt argb8888 --ovl-layout tile32 \
	    --ovl-src 7,2 --ovl-alpha 200 --premult --crc) || status=1; \
	if echo "$$crc" | grep -Eqx '[0-9a-f]{8}' && [ "$$crc" != "$$plain" ]; then \
	    echo "ajg_ref: premultiplied overlay over nv12 rot 270 mirror, CRC $$crc"; \
	else \
	    echo "ajg_ref: FAIL, no CRC from the overlay command line"; status=1; \
	fi; \
	exit $$status
