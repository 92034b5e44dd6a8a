+incdir+../../../rtl/include
../../../rtl/ajg_dec_unpack.v
../../../rtl/ajg_dec.v
tb_dec.sv
