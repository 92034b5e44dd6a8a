[gold]
read_slang -I @GOLD@/include @GOLD@/ajg_tgen.v @GOLD@/ajg_tgen_lock.v @GOLD@/ajg_tgen_count.v @GOLD@/ajg_tgen_event.v --top ajg_tgen
prep -flatten -top ajg_tgen

[gate]
read_slang -I @GATE@/include @GATE@/ajg_tgen.v @GATE@/ajg_tgen_lock.v @GATE@/ajg_tgen_count.v @GATE@/ajg_tgen_event.v --top ajg_tgen
prep -flatten -top ajg_tgen

[match *]
# A flattened name carries its instance path, and a port keeps a name in
# every module that it passes through.
gold-nomatch tgen_decide_q,*.tgen_decide_q
gate-nomatch tgen_decide_q,*.tgen_decide_q
gold-nomatch tgen_state_q,*.tgen_state_q
gate-nomatch tgen_state_q,*.tgen_state_q

[collect *]
join *

# The quick SAT strategy is left out. On a reset value it passed a partition
# that PDR shows to differ, so only PDR is trusted here.
[strategy sby]
use sby
depth 5
engine abc pdr
timeout 600
