[gold]
read_slang -I @GOLD@/include @GOLD@/ajg_fifo.v @GOLD@/ajg_trd.v --top ajg_trd
prep -top ajg_trd

[gate]
read_slang -I @GATE@/include @GATE@/ajg_fifo.v @GATE@/ajg_trd.v --top ajg_trd
prep -top ajg_trd

[match *]
gold-nomatch trd_v_last_q
gate-nomatch trd_v_last_q
gold-nomatch trd_state_q
gate-nomatch trd_state_q
gold-nomatch trd_issue
gate-nomatch trd_issue
gold-nomatch trd_line_end
gate-nomatch trd_line_end

[collect *]
join *

[strategy sby]
use sby
depth 5
engine abc pdr
