[tasks]
ml16
ml24
ml32
ml2160

[options]
mode prove
depth 1
timeout 60

[engines]
smtbmc bitwuzla

[script]
ml16: read_slang ajg_map_formal.sv --top ajg_map_formal -G MAX_LINE=16
ml24: read_slang ajg_map_formal.sv --top ajg_map_formal -G MAX_LINE=24
ml32: read_slang ajg_map_formal.sv --top ajg_map_formal -G MAX_LINE=32
ml2160: read_slang ajg_map_formal.sv --top ajg_map_formal -G MAX_LINE=2160
prep -top ajg_map_formal

[files]
ajg_map_formal.sv
