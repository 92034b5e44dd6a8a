[gold]
# Units out of the fault's reach are black boxes, so their inputs are compared
# and their outputs are free.
read_slang -F @GOLD@/ajg.f --top ajg_top --blackboxed-module ajg_cfg --blackboxed-module ajg_tgen --blackboxed-module ajg_axr --blackboxed-module ajg_tbw --blackboxed-module ajg_tbuf --blackboxed-module ajg_trd --blackboxed-module ajg_cvt --blackboxed-module ajg_clr --blackboxed-module ajg_out --blackboxed-module ajg_mon
prep -top ajg_top

[gate]
read_slang -F @GATE@/ajg.f --top ajg_top --blackboxed-module ajg_cfg --blackboxed-module ajg_tgen --blackboxed-module ajg_axr --blackboxed-module ajg_tbw --blackboxed-module ajg_tbuf --blackboxed-module ajg_trd --blackboxed-module ajg_cvt --blackboxed-module ajg_clr --blackboxed-module ajg_out --blackboxed-module ajg_mon
prep -top ajg_top

[match *]
gold-nomatch *walk_tile_full_m1_s3
gate-nomatch *walk_tile_full_m1_s3
gold-nomatch *walk_run_tile_beats_m1
gate-nomatch *walk_run_tile_beats_m1
gold-nomatch *walk_it_tail
gate-nomatch *walk_it_tail

[collect *]
join *

[partition *]
# Readers of the head flag and tile count take their gold logic, reset included.
amend *walk_it_tiles_left_q
amend *walk_it_head_q

# The quick SAT strategy is left out. On a reset value it passed a partition
# that PDR shows to differ, so only PDR is trusted here.
[strategy sby]
use sby
depth 5
engine abc pdr
timeout 1500
