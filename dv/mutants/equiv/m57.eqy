[gold]
read_slang -I @GOLD@/include @GOLD@/ajg_tgen.v --top ajg_tgen
prep -top ajg_tgen

[gate]
read_slang -I @GATE@/include @GATE@/ajg_tgen.v --top ajg_tgen
prep -top ajg_tgen

[match *]
gold-nomatch tgen_cyc_q
gate-nomatch tgen_cyc_q
gold-nomatch tgen_run
gate-nomatch tgen_run
gold-nomatch tgen_start
gate-nomatch tgen_start
gold-nomatch tgen_slot
gate-nomatch tgen_slot
gold-nomatch tgen_line_end
gate-nomatch tgen_line_end
gold-nomatch tgen_frame_last
gate-nomatch tgen_frame_last
gold-nomatch tgen_due_wrap
gate-nomatch tgen_due_wrap

[collect *]
join *

[partition *]
# Readers of the state register take its gold logic, reset included.
amend tgen_state_q

# The quick SAT strategy is left out. On a reset value it passed a partition
# that PDR shows to differ, so only PDR is trusted here.
[strategy sby]
use sby
depth 5
engine abc pdr
timeout 1500
