[gold]
# The header planner and its RAMs are out of the fault's reach, so they are
# black boxes.
read_slang -I @GOLD@/include @GOLD@/ajg_walk_shift.v @GOLD@/ajg_ram_sp.v @GOLD@/ajg_walk_hdr.v @GOLD@/ajg_walk_plane.v @GOLD@/ajg_walk.v @GOLD@/ajg_walk_req.v --top ajg_walk --blackboxed-module ajg_walk_hdr --blackboxed-module ajg_ram_sp
prep -top ajg_walk

[gate]
read_slang -I @GATE@/include @GATE@/ajg_walk_shift.v @GATE@/ajg_ram_sp.v @GATE@/ajg_walk_hdr.v @GATE@/ajg_walk_plane.v @GATE@/ajg_walk.v @GATE@/ajg_walk_req.v --top ajg_walk --blackboxed-module ajg_walk_hdr --blackboxed-module ajg_ram_sp
prep -top ajg_walk

[match *]
gold-nomatch *walk_ya_s1
gate-nomatch *walk_ya_s1
gold-nomatch *walk_slab_first_s2
gate-nomatch *walk_slab_first_s2
gold-nomatch *walk_row_first_s2
gate-nomatch *walk_row_first_s2
gold-nomatch *walk_mul_rows_s2
gate-nomatch *walk_mul_rows_s2
gold-nomatch *walk_slab_bytes
gate-nomatch *walk_slab_bytes
gold-nomatch *walk_col_part*
gate-nomatch *walk_col_part*
gold-nomatch *walk_lines_m1_s3
gate-nomatch *walk_lines_m1_s3
gold-nomatch *walk_y_first_s3
gate-nomatch *walk_y_first_s3
gold-nomatch *walk_slab_phase_s3
gate-nomatch *walk_slab_phase_s3
gold-nomatch *walk_product_*
gate-nomatch *walk_product_*
gold-nomatch *walk_term_*
gate-nomatch *walk_term_*
gold-nomatch *walk_csa_*
gate-nomatch *walk_csa_*
gold-nomatch *walk_sum_*
gate-nomatch *walk_sum_*
gold-nomatch *walk_carry_*
gate-nomatch *walk_carry_*
gold-nomatch *walk_init_*
gate-nomatch *walk_init_*
gold-nomatch *walk_line_init_s6
gate-nomatch *walk_line_init_s6
gold-nomatch walk_plan_state
gate-nomatch walk_plan_state
gold-nomatch *walk_band_load
gate-nomatch *walk_band_load
gold-nomatch *walk_run_en
gate-nomatch *walk_run_en

[collect *]
join *

[partition *]
# Readers of the band state take its gold logic, reset included.
amend walk_state_q
amend walk_settle_q

# The quick SAT strategy is left out. On a reset value it passed a partition
# that PDR shows to differ, so only induction and PDR are trusted here.
[strategy induction]
# The offset partitions carry the row multipliers, and PDR did not close them
# in 20 minutes. Induction does, because the band pipeline settles within 6
# cycles and a band load comes at least 13 cycles after reset.
use sby
depth 8
engine smtbmc bitwuzla
timeout 1500

[strategy sby]
use sby
depth 5
engine abc pdr
timeout 1500
