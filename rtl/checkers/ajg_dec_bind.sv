// Binds the decoder checker into every ajg_dec
bind ajg_dec ajg_dec_chk #(
    .IDS(IDS)
) u_dec_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .axr_beat_valid(axr_beat_valid),
    .dec_beat_ready(dec_beat_ready),
    .axr_beat_data (axr_beat_data),
    .axr_beat_resp (axr_beat_resp),
    .axr_beat_index(axr_beat_index),
    .axr_beat_desc (dec_head_desc_s0),
    .axr_beat_id   (axr_beat_id),
    .dec_beat_valid(dec_beat_valid),
    .tbw_beat_ready(tbw_beat_ready),
    .dec_beat_data (dec_beat_data),
    .dec_beat_resp (dec_beat_resp),
    .dec_beat_index(dec_beat_index),
    .dec_beat_desc (dec_out_desc),
    .dec_idle      (dec_idle),
    .coded         (dec_coded_s0),
    .first         (dec_first_s0),
    .last          (dec_last_s0),
    .sel_pass      (dec_sel_pass),
    .issue         (dec_issue_w),
    .issue_k       (dec_k_w),
    .issue_end     (dec_end_w),
    .issue_desc    (dec_desc_w),
    .fifo_pop      (dec_fifo_pop),
    .open          (dec_open_q)
);
