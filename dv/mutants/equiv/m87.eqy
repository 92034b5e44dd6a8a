[gold]
read_slang -I @GOLD@/include @GOLD@/ajg_dec_unpack.v @GOLD@/ajg_dec.v --top ajg_dec
prep -top ajg_dec

[gate]
read_slang -I @GATE@/include @GATE@/ajg_dec_unpack.v @GATE@/ajg_dec.v --top ajg_dec
prep -top ajg_dec

[match *]
gold-nomatch dec_hold_pass_q
gate-nomatch dec_hold_pass_q
gold-nomatch dec_sel_pass
gate-nomatch dec_sel_pass

[collect *]
join *

[partition *]
# Readers of the FIFO count and empty flag take their gold logic, reset
# included.
amend dec_fifo_count_q
amend dec_fifo_empty_q

# The quick SAT strategy is left out. It passes this proof even without the
# amend above, which PDR shows to be needed, so only PDR is trusted here.
[strategy sby]
use sby
depth 5
engine abc pdr
