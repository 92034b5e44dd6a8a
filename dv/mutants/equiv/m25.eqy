[gold]
read_slang -I @GOLD@/include @GOLD@/ajg_cvt_csc.v @GOLD@/ajg_cvt.v --top ajg_cvt
prep -top ajg_cvt
flatten

[gate]
read_slang -I @GATE@/include @GATE@/ajg_cvt_csc.v @GATE@/ajg_cvt.v --top ajg_cvt
prep -top ajg_cvt
flatten

[match *]
gold-nomatch *cvt_cb*
gate-nomatch *cvt_cb*
gold-nomatch *cvt_kgu_s4
gate-nomatch *cvt_kgu_s4

[collect *]
join *

[strategy sby]
use sby
depth 5
engine smtbmc yices
