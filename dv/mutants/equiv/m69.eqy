[gold]
read_slang -I @GOLD@/include @GOLD@/ajg_mon.v --top ajg_mon
prep -top ajg_mon

[gate]
read_slang -I @GATE@/include @GATE@/ajg_mon.v --top ajg_mon
prep -top ajg_mon

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine abc pdr
