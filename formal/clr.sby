[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20
timeout 300

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -I . ajg_rst_sync.v ajg_ram_sp.v ajg_clr_curve.v ajg_clr_lut.v ajg_clr_blend.v ajg_clr.v ajg_clr_formal.sv --top ajg_clr_formal --blackboxed-module ajg_ram_sp
delete t:ajg_ram_sp
prep -top ajg_clr_formal

[files]
../rtl/include/ajg_defs.vh
../rtl/ajg_rst_sync.v
../rtl/ajg_ram_sp.v
../rtl/ajg_clr_curve.v
../rtl/ajg_clr_lut.v
../rtl/ajg_clr_blend.v
../rtl/ajg_clr.v
ajg_clr_formal.sv
