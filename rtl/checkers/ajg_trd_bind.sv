// Binds the reader checker
bind ajg_trd ajg_trd_chk #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .CREDIT_W  (CREDIT_W)
) u_trd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_out_w(cfg_out_w),
    .cfg_band_skip(cfg_band_skip),
    .tbuf_bank_full(tbuf_bank_full),
    .tgen_de_win(tgen_de_win),
    .trd_bank_take(trd_bank_take),
    .trd_bank_release(trd_bank_release),
    .trd_bank(trd_bank),
    .trd_rd_bank(trd_rd_bank),
    .trd_rd_en(trd_rd_en),
    .trd_pix_valid(trd_pix_valid),
    .trd_pix_empty(trd_pix_empty),
    .trd_push_s4(trd_push_s4),
    .trd_fifo_in_ready(trd_fifo_in_ready),
    .trd_credit_q(trd_credit_q),
    .trd_restart(trd_restart),
    .trd_line_end(trd_line_end),
    .trd_rd_valid_s2(trd_rd_valid_s2),
    .trd_rd_valid_s3(trd_rd_valid_s3),
    .trd_ascending_q(trd_ascending_q),
    .trd_line_first_q(trd_line_first_q),
    .trd_band_q(trd_band_q)
);
