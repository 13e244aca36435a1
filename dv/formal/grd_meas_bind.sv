// Properties of grd_meas in a simulation
bind grd_meas grd_meas_props #(
    .NUM_CHANNELS(grd_pkg::MAX_CHANNELS)
) u_meas_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_tic_index   (i_tic_index),
    .o_open_now    (o_open_now),
    .o_open_slot   (o_open_slot),
    .o_open        (o_open),
    .i_member_valid(i_member_valid),
    .i_member_count(i_member_count),
    .i_token_valid (i_token_valid),
    .i_token       (i_token),
    .o_rec_drop    (o_rec_drop),
    .i_close_push  (close_push),
    .i_close_slot  (head_r),
    .i_queue_valid (queue_valid),
    .i_queue_ready (queue_ready),
    .i_queue_data  (queue_data),
    .i_ring_enable (i_ring_enable),
    .i_ring_full   (i_ring_full),
    .o_rec_valid   (o_rec_valid),
    .i_rec_ready   (i_rec_ready),
    .o_rec         (o_rec),
    .i_track       (1'b0)
);
