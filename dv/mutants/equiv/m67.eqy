[gold]
# Units out of the fault's reach are black boxes, so their inputs are compared
# and their outputs are free.
read_slang -F @GOLD@/ajg.f --top ajg_top --blackboxed-module ajg_cfg --blackboxed-module ajg_tgen --blackboxed-module ajg_walk_plane --blackboxed-module ajg_tbw --blackboxed-module ajg_trd --blackboxed-module ajg_cvt --blackboxed-module ajg_clr --blackboxed-module ajg_out --blackboxed-module ajg_mon --blackboxed-module ajg_ram_sp
prep -top ajg_top

[gate]
read_slang -F @GATE@/ajg.f --top ajg_top --blackboxed-module ajg_cfg --blackboxed-module ajg_tgen --blackboxed-module ajg_walk_plane --blackboxed-module ajg_tbw --blackboxed-module ajg_trd --blackboxed-module ajg_cvt --blackboxed-module ajg_clr --blackboxed-module ajg_out --blackboxed-module ajg_mon --blackboxed-module ajg_ram_sp
prep -top ajg_top

[match *]
gold-nomatch *walk_req_valid
gate-nomatch *walk_req_valid
gold-nomatch *walk_req_addr
gate-nomatch *walk_req_addr
gold-nomatch u_walk.u_req.walk_out_valid_q
gate-nomatch u_walk.u_req.walk_out_valid_q
gold-nomatch u_walk.u_req.walk_out_addr_q
gate-nomatch u_walk.u_req.walk_out_addr_q
gold-nomatch u_axr.axr_req_fire
gate-nomatch u_axr.axr_req_fire

[collect *]
join *

# The quick SAT strategy is left out. On a reset value it passed a partition
# that PDR shows to differ, so only PDR is trusted here.
[strategy sby]
use sby
depth 5
engine abc pdr
timeout 1500
