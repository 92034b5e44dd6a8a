+incdir+../../../rtl/include
../../../rtl/ajg_ram_sp.v
../../../rtl/ajg_tbw.v
../../../rtl/ajg_tbuf.v
../../../rtl/checkers/ajg_tbw_chk.sv
../../../rtl/checkers/ajg_tbw_bind.sv
../../../rtl/checkers/ajg_tbw_formal_chk.sv
../../../rtl/checkers/ajg_tbw_formal_bind.sv
../../../rtl/checkers/ajg_tbuf_chk.sv
../../../rtl/checkers/ajg_tbuf_bind.sv
../../../rtl/checkers/ajg_tbuf_formal_chk.sv
../../../rtl/checkers/ajg_tbuf_formal_bind.sv
tb_tbuf.sv
