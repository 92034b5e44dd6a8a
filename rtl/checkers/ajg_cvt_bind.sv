// Binds the conversion checker
bind ajg_cvt ajg_cvt_chk u_cvt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .trd_pix_valid(trd_pix_valid),
    .trd_pix_empty(trd_pix_empty),
    .cvt_pix_valid(cvt_pix_valid),
    .cvt_pix_empty(cvt_pix_empty)
);
