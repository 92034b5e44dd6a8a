// Binds the conversion checker
bind ajg_cvt ajg_cvt_chk u_cvt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .trd_pix_valid(trd_pix_valid),
    .trd_pix_empty(trd_pix_empty),
    .cvt_pix_valid(cvt_pix_valid),
    .cvt_pix_empty(cvt_pix_empty),
    .cb0_s1(cvt_cb0_s1),
    .cb1_s1(cvt_cb1_s1),
    .cr0_s1(cvt_cr0_s1),
    .cr1_s1(cvt_cr1_s1),
    .cb0_s2(cvt_cb0_s2),
    .cb1_s2(cvt_cb1_s2),
    .cr0_s2(cvt_cr0_s2),
    .cr1_s2(cvt_cr1_s2),
    .premult(cvt_premult_q),
    .rgb0_s2(cvt_rgb0_s2),
    .rgb1_s2(cvt_rgb1_s2),
    .alpha0_s2(cvt_alpha0_s2),
    .alpha1_s2(cvt_alpha1_s2),
    .rgb0_s5(cvt_rgb0_s5),
    .rgb1_s5(cvt_rgb1_s5)
);
