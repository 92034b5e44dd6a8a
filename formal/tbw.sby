[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 8
bmc: mode bmc
bmc: depth 8
timeout 400

[engines]
smtbmc bitwuzla

[script]
read_slang -I . ajg_tbw.v ajg_tbw_formal.sv --top ajg_tbw_formal -G MAX_LINE=16
prep -top ajg_tbw_formal
memory_map
opt -fast

[files]
../rtl/include/ajg_defs.vh
../rtl/ajg_tbw.v
ajg_tbw_formal.sv
