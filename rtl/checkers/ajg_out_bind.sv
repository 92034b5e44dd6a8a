// Binds the output checker
bind ajg_out ajg_out_chk u_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_bg_color(cfg_bg_color),
    .cfg_fill_color(cfg_fill_color),
    .tgen_de(tgen_de),
    .tgen_de_win(tgen_de_win),
    .tgen_de_line_first(tgen_de_line_first),
    .tgen_de_frame_first(tgen_de_frame_first),
    .tgen_de_frame_last(tgen_de_frame_last),
    .mon_fill(mon_fill),
    .clr_pix_valid(clr_pix_valid),
    .clr_pix_empty(clr_pix_empty),
    .pix_valid(pix_valid),
    .pix_data(pix_data),
    .pix_line_start(pix_line_start),
    .pix_frame_start(pix_frame_start),
    .out_crc_valid(out_crc_valid)
);
