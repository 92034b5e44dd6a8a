[tasks]
ml16
ml24
ml32
ml72
ml512
ml2160

[options]
mode prove
depth 1
timeout 120

[engines]
smtbmc bitwuzla

[script]
ml16: read_slang ajg_map_formal.sv --top ajg_map_formal -G MAX_LINE=16 -G TWO_PLANE=0
ml24: read_slang ajg_map_formal.sv --top ajg_map_formal -G MAX_LINE=24 -G TWO_PLANE=0
ml32: read_slang ajg_map_formal.sv --top ajg_map_formal -G MAX_LINE=32 -G TWO_PLANE=0
ml72: read_slang ajg_map_formal.sv --top ajg_map_formal -G MAX_LINE=72
ml512: read_slang ajg_map_formal.sv --top ajg_map_formal -G MAX_LINE=512
ml2160: read_slang ajg_map_formal.sv --top ajg_map_formal -G MAX_LINE=2160
prep -top ajg_map_formal

[files]
ajg_map_formal.sv
