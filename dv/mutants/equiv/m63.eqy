[gold]
# The header planner and its RAMs are out of the fault's reach, so they are
# black boxes.
read_slang -I @GOLD@/include @GOLD@/ajg_walk_shift.v @GOLD@/ajg_ram_sp.v @GOLD@/ajg_walk_hdr.v @GOLD@/ajg_walk_plane.v @GOLD@/ajg_walk.v @GOLD@/ajg_walk_req.v --top ajg_walk --blackboxed-module ajg_walk_hdr --blackboxed-module ajg_ram_sp
prep -top ajg_walk

[gate]
read_slang -I @GATE@/include @GATE@/ajg_walk_shift.v @GATE@/ajg_ram_sp.v @GATE@/ajg_walk_hdr.v @GATE@/ajg_walk_plane.v @GATE@/ajg_walk.v @GATE@/ajg_walk_req.v --top ajg_walk --blackboxed-module ajg_walk_hdr --blackboxed-module ajg_ram_sp
prep -top ajg_walk

[match *]
gold-nomatch *walk_tile_last_s2
gate-nomatch *walk_tile_last_s2
gold-nomatch *walk_tiles_m1_s3
gate-nomatch *walk_tiles_m1_s3
gold-nomatch *walk_band_load
gate-nomatch *walk_band_load
gold-nomatch *walk_run_en
gate-nomatch *walk_run_en
gold-nomatch *walk_it_take
gate-nomatch *walk_it_take
# The iterator's valid flag is also named by the plane port and the walker
# wires of the three planes, and by the request pipeline's ports.
gold-nomatch *walk_it_valid_q
gate-nomatch *walk_it_valid_q
gold-nomatch *walk_run_valid
gate-nomatch *walk_run_valid
gold-nomatch walk_luma_valid
gate-nomatch walk_luma_valid
gold-nomatch walk_chroma_valid
gate-nomatch walk_chroma_valid
gold-nomatch walk_ovl_valid
gate-nomatch walk_ovl_valid
gold-nomatch u_req.walk_luma_valid
gate-nomatch u_req.walk_luma_valid
gold-nomatch u_req.walk_chroma_valid
gate-nomatch u_req.walk_chroma_valid
gold-nomatch u_req.walk_ovl_valid
gate-nomatch u_req.walk_ovl_valid

[collect *]
join *

[partition *]
# Readers of the band state take its gold logic, reset included.
amend walk_state_q
amend walk_settle_q

# The quick SAT strategy is left out. On a reset value it passed a partition
# that PDR shows to differ, so only PDR is trusted here.
[strategy sby]
use sby
depth 5
engine abc pdr
timeout 1500
