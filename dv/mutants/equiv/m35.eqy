[gold]
# Units out of the fault's reach are black boxes, so their inputs are compared
# and their outputs are free.
read_slang -F @GOLD@/ajg.f --top ajg_top --blackboxed-module ajg_cfg --blackboxed-module ajg_tgen --blackboxed-module ajg_walk --blackboxed-module ajg_axr --blackboxed-module ajg_trd --blackboxed-module ajg_cvt --blackboxed-module ajg_clr --blackboxed-module ajg_out --blackboxed-module ajg_mon --blackboxed-module ajg_ram_sp
prep -top ajg_top

[gate]
read_slang -F @GATE@/ajg.f --top ajg_top --blackboxed-module ajg_cfg --blackboxed-module ajg_tgen --blackboxed-module ajg_walk --blackboxed-module ajg_axr --blackboxed-module ajg_trd --blackboxed-module ajg_cvt --blackboxed-module ajg_clr --blackboxed-module ajg_out --blackboxed-module ajg_mon --blackboxed-module ajg_ram_sp
prep -top ajg_top

[match *]
gold-nomatch u_tbw.tbw_bank_s*
gate-nomatch u_tbw.tbw_bank_s*
gold-nomatch u_tbw.tbw_valid_s*
gate-nomatch u_tbw.tbw_valid_s*
gold-nomatch u_tbw.tbw_select_s3*
gate-nomatch u_tbw.tbw_select_s3*
gold-nomatch u_tbw.g_lane_s3*
gate-nomatch u_tbw.g_lane_s3*
gold-nomatch u_tbw.tbw_wr_en_c
gate-nomatch u_tbw.tbw_wr_en_c
gold-nomatch u_tbw.tbw_wr_en_s4
gate-nomatch u_tbw.tbw_wr_en_s4
gold-nomatch u_tbw.tbw_beat_done_s4
gate-nomatch u_tbw.tbw_beat_done_s4
gold-nomatch *tbw_wr_en
gate-nomatch *tbw_wr_en
gold-nomatch *tbw_wr_bank
gate-nomatch *tbw_wr_bank
gold-nomatch *tbw_beat_done
gate-nomatch *tbw_beat_done
gold-nomatch *tbw_beat_bank
gate-nomatch *tbw_beat_bank
gold-nomatch u_tbuf.tbuf_wr_en_s1
gate-nomatch u_tbuf.tbuf_wr_en_s1
gold-nomatch u_tbuf.tbuf_wr_bank_s1
gate-nomatch u_tbuf.tbuf_wr_bank_s1
gold-nomatch u_tbuf.tbuf_wr_owned
gate-nomatch u_tbuf.tbuf_wr_owned

[collect *]
join *

# The quick SAT strategy is left out. On a reset value it passed a partition
# that PDR shows to differ, so only PDR is trusted here.
[strategy sby]
use sby
depth 5
engine abc pdr
timeout 1500
