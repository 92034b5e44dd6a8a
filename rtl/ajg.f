+incdir+include
ajg_rst_sync.v
ajg_fifo_ram.v
ajg_ram_sp.v
ajg_ram_2p.v
ajg_cfg_color.v
ajg_cfg.v
ajg_cfg_base.v
ajg_cfg_check.v
ajg_cfg_commit.v
ajg_cfg_status.v
ajg_cfg_shift.v
ajg_cfg_ovl.v
ajg_cfg_read.v
ajg_tgen.v
ajg_tgen_lock.v
ajg_tgen_count.v
ajg_tgen_event.v
ajg_walk_shift.v
ajg_walk.v
ajg_walk_req.v
ajg_walk_hdr.v
ajg_walk_plane.v
ajg_axr.v
ajg_dec_unpack.v
ajg_dec.v
ajg_tbw.v
ajg_tbuf.v
ajg_trd.v
ajg_trd_seq.v
ajg_trd_plan.v
ajg_trd_asm.v
ajg_cvt_csc.v
ajg_cvt_recip.v
ajg_cvt_unpremult.v
ajg_cvt.v
ajg_clr_curve.v
ajg_clr_lut.v
ajg_clr_blend.v
ajg_clr.v
ajg_out_crc.v
ajg_out.v
ajg_mon.v
ajg_top.v
