[gold]
read_slang -I @GOLD@/include @GOLD@/ajg_tgen.v --top ajg_tgen
prep -top ajg_tgen

[gate]
read_slang -I @GATE@/include @GATE@/ajg_tgen.v --top ajg_tgen
prep -top ajg_tgen

[match *]
gold-nomatch tgen_decide_q
gate-nomatch tgen_decide_q
gold-nomatch tgen_state_q
gate-nomatch tgen_state_q

[collect *]
join *

# The quick SAT strategy is left out. On a reset value it passed a partition
# that PDR shows to differ, so only PDR is trusted here.
[strategy sby]
use sby
depth 5
engine abc pdr
timeout 600
