// Bind of the tbuf proof checks
bind ajg_tbuf ajg_tbuf_formal_chk u_tbuf_formal_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .walk_req_valid (walk_req_valid),
    .axr_req_ready  (axr_req_ready),
    .walk_req_bank  (walk_req_bank),
    .walk_req_len   (walk_req_len),
    .tbw_beat_done  (tbw_beat_done),
    .tbw_beat_bank  (tbw_beat_bank),
    .state0         (tbuf_state_q[0]),
    .state1         (tbuf_state_q[1]),
    .ovl_taken      (tbuf_ovl_taken_q),
    .base_done      (tbuf_base_done_q),
    .count0         (tbuf_count_q[0]),
    .count1         (tbuf_count_q[1]),
    .ram_wr_bank    (tbuf_wr_bank_s1),
    .ram_wr_en      (tbuf_wr_en_s1),
    .ram_rd_bank    (tbuf_rd_bank_s1),
    .ram_rd_en      (tbuf_rd_en_s1),
    .ram_ovl_rd_bank(tbuf_ovl_rd_bank_s1),
    .ram_ovl_rd_en  (tbuf_ovl_rd_en_s1)
);
