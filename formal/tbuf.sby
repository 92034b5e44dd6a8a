[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 300

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -I . ajg_ram_sp.v ajg_tbuf.v ajg_tbuf_formal.sv --top ajg_tbuf_formal -G MAX_LINE=16
prep -top ajg_tbuf_formal

[files]
../rtl/include/ajg_defs.vh
../rtl/ajg_ram_sp.v
../rtl/ajg_tbuf.v
ajg_tbuf_formal.sv
