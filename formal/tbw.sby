[tasks]
prove rgb
cover rgb
bmc rgb
prove_planar planar_base
prove_planar_overlay_rot0 planar_mixed_rot0
prove_planar_overlay_rot90 planar_mixed_rot90
cover_planar planar_mixed
bmc_planar planar_mixed

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 8
bmc: mode bmc
bmc: depth 8
prove_planar: mode prove
prove_planar: depth 1
prove_planar_overlay_rot0: mode prove
prove_planar_overlay_rot0: depth 1
prove_planar_overlay_rot90: mode prove
prove_planar_overlay_rot90: depth 1
cover_planar: mode cover
cover_planar: depth 8
bmc_planar: mode bmc
bmc_planar: depth 8
timeout 3600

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
