[gold]
# The RAMs are out of the fault's reach, so they are black boxes.
read_slang -I @GOLD@/include @GOLD@/ajg_ram_sp.v @GOLD@/ajg_clr_lut.v --top ajg_clr_lut --blackboxed-module ajg_ram_sp
prep -top ajg_clr_lut

[gate]
read_slang -I @GATE@/include @GATE@/ajg_ram_sp.v @GATE@/ajg_clr_lut.v --top ajg_clr_lut --blackboxed-module ajg_ram_sp
prep -top ajg_clr_lut

[collect *]
join *

# The quick SAT strategy is left out. It has passed a partition that PDR shows
# to differ, so only PDR is trusted here.
[strategy sby]
use sby
depth 5
engine abc pdr
timeout 600
