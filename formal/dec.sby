[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24
bmc: mode bmc
bmc: depth 24
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I . ajg_dec_unpack.v ajg_dec.v ajg_dec_formal.sv --top ajg_dec_formal
prep -top ajg_dec_formal
cutpoint ajg_dec_formal/u_dec.u_unpack.dec_data
memory_map
opt -fast
opt_clean

[files]
../rtl/include/ajg_defs.vh
../rtl/ajg_dec_unpack.v
../rtl/ajg_dec.v
ajg_dec_formal.sv
