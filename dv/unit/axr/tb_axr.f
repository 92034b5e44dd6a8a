+incdir+../../../rtl/include
../../../rtl/ajg_axr.v
../../../rtl/checkers/ajg_axr_chk.sv
../../../rtl/checkers/ajg_axr_bind.sv
tb_axr.sv
