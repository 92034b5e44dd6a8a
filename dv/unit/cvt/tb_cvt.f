+incdir+../../../rtl/include
../../../rtl/ajg_cvt_recip.v
../../../rtl/ajg_cvt_unpremult.v
../../../rtl/ajg_cvt_csc.v
../../../rtl/ajg_cvt.v
../../../rtl/checkers/ajg_cvt_chk.sv
../../../rtl/checkers/ajg_cvt_bind.sv
tb_cvt.sv
