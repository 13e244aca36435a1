// Properties of every grd_ring_writer in a simulation
bind grd_ring_writer grd_ring_writer_props #(
    .BEATS          (BEATS),
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .OWED_W         (OWED_W)
) u_ring_writer_props (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cfg      (i_cfg),
    .i_clear    (i_clear),
    .i_rec_valid(i_rec_valid),
    .o_rec_ready(o_rec_ready),
    .o_aw_valid (o_aw_valid),
    .i_aw_ready (i_aw_ready),
    .o_aw_addr  (o_aw_addr),
    .o_w_valid  (o_w_valid),
    .i_w_ready  (i_w_ready),
    .o_w_last   (o_w_last),
    .i_b_valid  (i_b_valid),
    .i_b_resp   (i_b_resp),
    .o_status   (o_status),
    .o_full     (o_full),
    .i_issue_ptr(issue_ptr_r),
    .i_owed     (owed_r),
    .i_ignore   (ignore_r)
);
