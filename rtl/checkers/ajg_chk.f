+incdir+../include
ajg_walk_chk.sv
ajg_walk_bind.sv
ajg_axr_chk.sv
ajg_axr_bind.sv
ajg_dec_chk.sv
ajg_dec_bind.sv
ajg_tbw_chk.sv
ajg_tbw_bind.sv
ajg_tbuf_chk.sv
ajg_tbuf_bind.sv
ajg_trd_chk.sv
ajg_trd_bind.sv
ajg_cvt_chk.sv
ajg_cvt_bind.sv
ajg_clr_chk.sv
ajg_clr_bind.sv
ajg_out_chk.sv
ajg_out_bind.sv
ajg_cfg_chk.sv
ajg_cfg_bind.sv
ajg_tgen_chk.sv
ajg_tgen_bind.sv
ajg_mon_chk.sv
ajg_mon_bind.sv
ajg_ram_chk.sv
ajg_ram_bind.sv
ajg_tbuf_formal_chk.sv
ajg_tbuf_formal_bind.sv
ajg_tbw_formal_chk.sv
ajg_tbw_formal_bind.sv
ajg_axr_formal_chk.sv
ajg_axr_formal_bind.sv
