[tasks]
prove rgb induct ci
cover rgb cover_mode ci
bmc rgb bmc_mode
prove_planar planar_base induct ci
prove_planar_overlay_rot0 planar_mixed_rot0 induct ci
prove_planar_overlay_rot90 planar_mixed_rot90 induct ci
cover_planar planar_mixed cover_mode ci
bmc_planar planar_mixed bmc_mode

[options]
induct: mode prove
induct: depth 1
cover_mode: mode cover
cover_mode: depth 8
bmc_mode: mode bmc
bmc_mode: depth 8
ci: timeout 1800
bmc_mode: timeout 3600

[engines]
smtbmc bitwuzla

[script]
rgb: read_slang -I . ajg_tbw.v ajg_tbw_formal.sv --top ajg_tbw_formal -G MAX_LINE=16
planar_base: read_slang -I . ajg_tbw.v ajg_tbw_formal.sv --top ajg_tbw_formal -G MAX_LINE=72 -G PLANAR=1 -G OVERLAY_BEATS=0
planar_mixed_rot0: read_slang -I . ajg_tbw.v ajg_tbw_formal.sv --top ajg_tbw_formal -G MAX_LINE=72 -G PLANAR=1 -G TRANSPOSED=0
planar_mixed_rot90: read_slang -I . ajg_tbw.v ajg_tbw_formal.sv --top ajg_tbw_formal -G MAX_LINE=72 -G PLANAR=1 -G TRANSPOSED=1
planar_mixed: read_slang -I . ajg_tbw.v ajg_tbw_formal.sv --top ajg_tbw_formal -G MAX_LINE=72 -G PLANAR=1
prep -top ajg_tbw_formal
memory_map
opt -fast

[files]
../rtl/include/ajg_defs.vh
../rtl/include/ajg_bank.vh
../rtl/ajg_tbw.v
ajg_tbw_formal.sv
