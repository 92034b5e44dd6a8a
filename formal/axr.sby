[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
bmc: mode bmc
bmc: depth 40
prove: timeout 300
cover: timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I . ajg_axr.v ajg_axr_formal.sv --top ajg_axr_formal
prep -top ajg_axr_formal
memory_map
opt -fast

[files]
../rtl/include/ajg_defs.vh
../rtl/ajg_axr.v
ajg_axr_formal.sv
