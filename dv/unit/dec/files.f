+incdir+../../../rtl/include
../../../rtl/ajg_dec_unpack.v
../../../rtl/ajg_dec.v
../../../rtl/checkers/ajg_dec_chk.sv
../../../rtl/checkers/ajg_dec_bind.sv
tb_dec.sv
