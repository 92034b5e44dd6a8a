[gold]
# The header RAMs are out of the fault's reach, so they are black boxes.
read_slang -I @GOLD@/include @GOLD@/ajg_ram_sp.v @GOLD@/ajg_walk_hdr.v --top ajg_walk_hdr --blackboxed-module ajg_ram_sp
prep -top ajg_walk_hdr

[gate]
read_slang -I @GATE@/include @GATE@/ajg_ram_sp.v @GATE@/ajg_walk_hdr.v --top ajg_walk_hdr --blackboxed-module ajg_ram_sp
prep -top ajg_walk_hdr

[match *]
gold-nomatch hdr_j0_g2
gate-nomatch hdr_j0_g2
gold-nomatch hdr_first_off_g3
gate-nomatch hdr_first_off_g3
gold-nomatch hdr_first_low_g4
gate-nomatch hdr_first_low_g4
gold-nomatch hdr_first_addr_g5
gate-nomatch hdr_first_addr_g5
gold-nomatch hdr_next_low_g4
gate-nomatch hdr_next_low_g4
gold-nomatch hdr_next_addr_g5
gate-nomatch hdr_next_addr_g5

[collect *]
join *

[partition *]
# Readers of the planner state take its gold logic, reset included.
amend hdr_state_q
amend hdr_settle_q

# The quick SAT strategy is left out. On a reset value it passed a partition
# that PDR shows to differ, so only PDR is trusted here.
[strategy sby]
use sby
depth 5
engine abc pdr
