[gold]
read_slang -I @GOLD@/include @GOLD@/ajg_mon.v --top ajg_mon
prep -top ajg_mon

[gate]
read_slang -I @GATE@/include @GATE@/ajg_mon.v --top ajg_mon
prep -top ajg_mon

[collect *]
join *

# The quick SAT strategy is left out. It has passed a partition that PDR shows
# to differ, so only PDR is trusted here.
[strategy sby]
use sby
depth 5
engine abc pdr
timeout 600
