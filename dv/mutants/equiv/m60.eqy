[gold]
read_slang -I @GOLD@/include @GOLD@/ajg_cfg_shift.v --top ajg_cfg_shift
prep -top ajg_cfg_shift

[gate]
read_slang -I @GATE@/include @GATE@/ajg_cfg_shift.v --top ajg_cfg_shift
prep -top ajg_cfg_shift

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine abc pdr
