// Bind of the tbw proof checks
bind ajg_tbw ajg_tbw_formal_chk #(
    .MAX_LINE(MAX_LINE)
) u_tbw_formal_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_fmt       (cfg_fmt),
    .cfg_layout    (cfg_layout),
    .cfg_rot       (cfg_rot),
    .cfg_mirror    (cfg_mirror),
    .cfg_transposed(cfg_transposed),
    .cfg_src_x     (cfg_src_x),
    .cfg_src_y     (cfg_src_y),
    .cfg_src_w     (cfg_src_w),
    .cfg_src_h     (cfg_src_h),
    .axr_beat_valid(axr_beat_valid),
    .axr_beat_data (axr_beat_data),
    .axr_beat_index(axr_beat_index),
    .axr_beat_plane(axr_beat_plane),
    .axr_beat_x    (axr_beat_x),
    .axr_beat_y    (axr_beat_y),
    .axr_beat_group(axr_beat_group),
    .tbw_wr_en     (tbw_wr_en),
    .tbw_wr_addr   (tbw_wr_addr),
    .tbw_wr_data   (tbw_wr_data),
    .run           (tbw_run_q),
    .half          (tbw_half_q)
);
