[tasks]
prove
cover
bmc

[options]
prove: mode prove
cover: mode cover
cover: depth 24
bmc: mode bmc
bmc: depth 32
timeout 600

[engines]
prove: abc pdr
cover: smtbmc bitwuzla
bmc: smtbmc bitwuzla

[script]
read_slang -I . ajg_dec_unpack.v ajg_dec.v ajg_dec_formal.sv --top ajg_dec_formal
prep -top ajg_dec_formal
flatten
memory_map
opt -fast
opt_clean

[files]
../rtl/include/ajg_defs.vh
../rtl/ajg_dec_unpack.v
../rtl/ajg_dec.v
ajg_dec_formal.sv
