[gold]
# The curves, the 3D LUTs and the blend are out of the fault's reach, so
# they are black boxes and their outputs are free.
read_slang -I @GOLD@/include @GOLD@/ajg_ram_sp.v @GOLD@/ajg_clr_curve.v @GOLD@/ajg_clr_lut.v @GOLD@/ajg_clr_blend.v @GOLD@/ajg_clr.v --top ajg_clr --blackboxed-module ajg_clr_curve --blackboxed-module ajg_clr_lut --blackboxed-module ajg_clr_blend
prep -top ajg_clr

[gate]
read_slang -I @GATE@/include @GATE@/ajg_ram_sp.v @GATE@/ajg_clr_curve.v @GATE@/ajg_clr_lut.v @GATE@/ajg_clr_blend.v @GATE@/ajg_clr.v --top ajg_clr --blackboxed-module ajg_clr_curve --blackboxed-module ajg_clr_lut --blackboxed-module ajg_clr_blend
prep -top ajg_clr

[match *]
gold-nomatch clr_tbl_sel_q
gate-nomatch clr_tbl_sel_q
gold-nomatch clr_tbl_entry*
gate-nomatch clr_tbl_entry*

[collect *]
join *

[partition *]
# The select register's reader takes the gold logic of the grant, which
# admits only tables 0 to 6.
amend clr_tbl_grant
amend clr_*_take
amend clr_sel_*

[strategy sby]
use sby
depth 5
engine abc pdr
