+incdir+../../../rtl/include
../../../rtl/ajg_fifo_ram.v
../../../rtl/ajg_ram_2p.v
../../../rtl/ajg_ram_sp.v
../../../rtl/ajg_tbuf.v
../../../rtl/ajg_trd_seq.v
../../../rtl/ajg_trd_plan.v
../../../rtl/ajg_trd_asm.v
../../../rtl/ajg_trd.v
../../../rtl/checkers/ajg_tbuf_chk.sv
../../../rtl/checkers/ajg_tbuf_bind.sv
../../../rtl/checkers/ajg_trd_chk.sv
../../../rtl/checkers/ajg_trd_bind.sv
tb_trd.sv
