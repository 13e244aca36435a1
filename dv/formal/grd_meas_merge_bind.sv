// Properties of grd_meas_merge in a simulation
bind grd_meas_merge grd_meas_merge_props #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_ENGINES (NUM_ENGINES)
) u_meas_merge_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_token_valid(i_token_valid),
    .i_token      (i_token),
    .o_token_room (o_token_room),
    .o_token_valid(o_token_valid),
    .o_token      (o_token),
    .i_free       (i_free),
    .i_queue_push (queue_push),
    .i_queue_ready(queue_ready),
    .i_note_push  (note_push),
    .i_note_valid (note_valid_r),
    .i_track      ('0)
);
