[gold]
# Units out of the fault's reach are black boxes, so their inputs are compared
# and their outputs are free.
read_slang -F @GOLD@/ajg.f --top ajg_top --blackboxed-module ajg_cfg --blackboxed-module ajg_tgen --blackboxed-module ajg_walk --blackboxed-module ajg_axr --blackboxed-module ajg_tbw --blackboxed-module ajg_trd_asm --blackboxed-module ajg_fifo_ram --blackboxed-module ajg_cvt --blackboxed-module ajg_clr --blackboxed-module ajg_out --blackboxed-module ajg_mon --blackboxed-module ajg_ram_sp
prep -top ajg_top

[gate]
read_slang -F @GATE@/ajg.f --top ajg_top --blackboxed-module ajg_cfg --blackboxed-module ajg_tgen --blackboxed-module ajg_walk --blackboxed-module ajg_axr --blackboxed-module ajg_tbw --blackboxed-module ajg_trd_asm --blackboxed-module ajg_fifo_ram --blackboxed-module ajg_cvt --blackboxed-module ajg_clr --blackboxed-module ajg_out --blackboxed-module ajg_mon --blackboxed-module ajg_ram_sp
prep -top ajg_top

[match *]
# The fault is in both readers, the base layer's (u_trd) and the overlay's
# (g_overlay.u_trd_ovl).
gold-nomatch *u_trd*.trd_v_last_q
gate-nomatch *u_trd*.trd_v_last_q
gold-nomatch *u_trd*.u_plan.trd_v_last
gate-nomatch *u_trd*.u_plan.trd_v_last
gold-nomatch *u_trd*.u_plan.plan_v_end
gate-nomatch *u_trd*.u_plan.plan_v_end
gold-nomatch *u_trd*.u_plan.plan_run_q
gate-nomatch *u_trd*.u_plan.plan_run_q
gold-nomatch *u_trd*.u_plan.plan_load
gate-nomatch *u_trd*.u_plan.plan_load
gold-nomatch *plan_start
gate-nomatch *plan_start
gold-nomatch *u_trd*.trd_state_q
gate-nomatch *u_trd*.trd_state_q
gold-nomatch *u_trd*.trd_take
gate-nomatch *u_trd*.trd_take
gold-nomatch *u_trd*.trd_issue
gate-nomatch *u_trd*.trd_issue
gold-nomatch *u_trd*.trd_line_end
gate-nomatch *u_trd*.trd_line_end
gold-nomatch *u_trd*.trd_band_end
gate-nomatch *u_trd*.trd_band_end
gold-nomatch *seq_next_first
gate-nomatch *seq_next_first
gold-nomatch *seq_next_last
gate-nomatch *seq_next_last
gold-nomatch *u_trd*.u_seq.seq_low_edge
gate-nomatch *u_trd*.u_seq.seq_low_edge
gold-nomatch *u_trd*.u_seq.seq_high_edge
gate-nomatch *u_trd*.u_seq.seq_high_edge
gold-nomatch *u_trd*.u_seq.seq_chroma_b_next
gate-nomatch *u_trd*.u_seq.seq_chroma_b_next
gold-nomatch *seq_load
gate-nomatch *seq_load
gold-nomatch *seq_run
gate-nomatch *seq_run
gold-nomatch *u_trd*.u_seq.seq_pick_*
gate-nomatch *u_trd*.u_seq.seq_pick_*
gold-nomatch *seq_issue
gate-nomatch *seq_issue
gold-nomatch *seq_line_end
gate-nomatch *seq_line_end
gold-nomatch *tbuf_bank_full
gate-nomatch *tbuf_bank_full
gold-nomatch u_tbuf.tbuf_state_q
gate-nomatch u_tbuf.tbuf_state_q
# The overlay reader takes a bank that it is owed, which only a band that
# completes in FILL makes it.
gold-nomatch *tbuf_ovl_bank_full
gate-nomatch *tbuf_ovl_bank_full
gold-nomatch u_tbuf.tbuf_ovl_owed_q
gate-nomatch u_tbuf.tbuf_ovl_owed_q
gold-nomatch u_tbuf.tbuf_ovl_taken_q
gate-nomatch u_tbuf.tbuf_ovl_taken_q
gold-nomatch u_tbuf.tbuf_fill_done
gate-nomatch u_tbuf.tbuf_fill_done

[collect *]
join *

# The quick SAT strategy is left out. On a reset value it passed a partition
# that PDR shows to differ, so only PDR is trusted here.
[strategy sby]
use sby
depth 5
engine abc pdr
timeout 1500
