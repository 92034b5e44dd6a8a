[gold]
# The header RAMs are out of the fault's reach, so they are black boxes.
read_slang -I @GOLD@/include @GOLD@/ajg_ram_sp.v @GOLD@/ajg_walk_hdr.v --top ajg_walk_hdr --blackboxed-module ajg_ram_sp
prep -top ajg_walk_hdr

[gate]
read_slang -I @GATE@/include @GATE@/ajg_ram_sp.v @GATE@/ajg_walk_hdr.v --top ajg_walk_hdr --blackboxed-module ajg_ram_sp
prep -top ajg_walk_hdr

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine abc pdr
