[gold]
read_slang -I @GOLD@/include @GOLD@/ajg_tgen.v @GOLD@/ajg_tgen_lock.v @GOLD@/ajg_tgen_count.v @GOLD@/ajg_tgen_event.v --top ajg_tgen
prep -flatten -top ajg_tgen

[gate]
read_slang -I @GATE@/include @GATE@/ajg_tgen.v @GATE@/ajg_tgen_lock.v @GATE@/ajg_tgen_count.v @GATE@/ajg_tgen_event.v --top ajg_tgen
prep -flatten -top ajg_tgen

[match *]
# A flattened name carries its instance path, and a port keeps a name in
# every module that it passes through.
gold-nomatch tgen_cyc_q,*.tgen_cyc_q
gate-nomatch tgen_cyc_q,*.tgen_cyc_q
gold-nomatch tgen_run,*.tgen_run
gate-nomatch tgen_run,*.tgen_run
gold-nomatch tgen_start,*.tgen_start
gate-nomatch tgen_start,*.tgen_start
gold-nomatch tgen_slot,*.tgen_slot
gate-nomatch tgen_slot,*.tgen_slot
gold-nomatch tgen_line_end,*.tgen_line_end
gate-nomatch tgen_line_end,*.tgen_line_end
gold-nomatch tgen_frame_last,*.tgen_frame_last
gate-nomatch tgen_frame_last,*.tgen_frame_last
gold-nomatch tgen_due_wrap,*.tgen_due_wrap
gate-nomatch tgen_due_wrap,*.tgen_due_wrap

[collect *]
join *

[partition *]
# Readers of the state register take its gold logic, reset included.
amend u_lock.tgen_state_q

# The quick SAT strategy is left out. On a reset value it passed a partition
# that PDR shows to differ, so only PDR is trusted here.
[strategy sby]
use sby
depth 5
engine abc pdr
timeout 1500
