[gold]
read_slang -I @GOLD@/include @GOLD@/ajg_tbw.v --top ajg_tbw
prep -top ajg_tbw

[gate]
read_slang -I @GATE@/include @GATE@/ajg_tbw.v --top ajg_tbw
prep -top ajg_tbw

[match *]
gold-nomatch tbw_last_s3
gate-nomatch tbw_last_s3
gold-nomatch tbw_valid_s3
gate-nomatch tbw_valid_s3

[collect *]
join *

# The quick SAT strategy is left out. On a reset value it passed a partition
# that PDR shows to differ, so only induction is trusted here.
[strategy sby]
use sby
depth 5
engine smtbmc yices
timeout 600
