// Bind of the tbw checker
bind ajg_tbw ajg_tbw_chk #(
    .MAX_LINE(MAX_LINE)
) u_tbw_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dec_beat_valid(dec_beat_valid),
    .tbw_beat_ready(tbw_beat_ready),
    .dec_beat_data(dec_beat_data),
    .dec_beat_index(dec_beat_index),
    .dec_beat_bank(dec_beat_bank),
    .dec_beat_plane(dec_beat_plane),
    .dec_beat_x(dec_beat_x),
    .dec_beat_y(dec_beat_y),
    .dec_beat_group(dec_beat_group),
    .dec_beat_layer(dec_beat_layer),
    .walk_bank_dx(walk_bank_dx),
    .walk_bank_dy(walk_bank_dy),
    .tbw_wr_layer(tbw_wr_layer),
    .tbw_wr_en(tbw_wr_en),
    .tbw_wr_addr(tbw_wr_addr),
    .tbw_beat_done(tbw_beat_done),
    .tbw_beat_bank(tbw_beat_bank),
    .run(tbw_run_q),
    .half(tbw_half_q),
    .two_cycle(tbw_two_cycle_s0),
    .layer(tbw_layer_s0),
    .stage_valid({tbw_valid_s3, tbw_valid_s2, tbw_valid_s1}),
    .stage_bank({tbw_bank_s3, tbw_bank_s2, tbw_bank_s1}),
    .select_valid(tbw_valid_s3),
    .select_flat({
      tbw_select_s3[7],
      tbw_select_s3[6],
      tbw_select_s3[5],
      tbw_select_s3[4],
      tbw_select_s3[3],
      tbw_select_s3[2],
      tbw_select_s3[1],
      tbw_select_s3[0]
    })
);
