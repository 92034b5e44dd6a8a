-F ../../../rtl/ajg.f
-F ../../../rtl/checkers/ajg_chk.f
tb_clr.sv
