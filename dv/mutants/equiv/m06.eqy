[gold]
read_slang -I @GOLD@/include @GOLD@/ajg_tgen.v @GOLD@/ajg_tgen_lock.v @GOLD@/ajg_tgen_count.v @GOLD@/ajg_tgen_event.v --top ajg_tgen
prep -flatten -top ajg_tgen

[gate]
read_slang -I @GATE@/include @GATE@/ajg_tgen.v @GATE@/ajg_tgen_lock.v @GATE@/ajg_tgen_count.v @GATE@/ajg_tgen_event.v --top ajg_tgen
prep -flatten -top ajg_tgen

[match *]
# A flattened name carries its instance path, and a port keeps a name in
# every module that it passes through.
gold-nomatch tgen_ha1_one_q,*.tgen_ha1_one_q
gate-nomatch tgen_ha1_one_q,*.tgen_ha1_one_q
gold-nomatch tgen_run,*.tgen_run
gate-nomatch tgen_run,*.tgen_run
gold-nomatch tgen_slot,*.tgen_slot
gate-nomatch tgen_slot,*.tgen_slot
gold-nomatch tgen_begin,*.tgen_begin
gate-nomatch tgen_begin,*.tgen_begin
gold-nomatch tgen_line_end,*.tgen_line_end
gate-nomatch tgen_line_end,*.tgen_line_end
gold-nomatch tgen_frame_last,*.tgen_frame_last
gate-nomatch tgen_frame_last,*.tgen_frame_last
gold-nomatch tgen_next_line,*.tgen_next_line
gate-nomatch tgen_next_line,*.tgen_next_line
gold-nomatch tgen_load_line,*.tgen_load_line
gate-nomatch tgen_load_line,*.tgen_load_line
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
timeout 600
