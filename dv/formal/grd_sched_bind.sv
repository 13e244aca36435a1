// Properties of every grd_sched in a simulation
bind grd_sched grd_sched_props #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_ENGINES (NUM_ENGINES),
    .ENGINE      (ENGINE)
) u_sched_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .o_pass_valid(o_pass_valid),
    .i_pass_ready(i_pass_ready),
    .o_pass      (o_pass),
    .i_done_valid(i_done_valid),
    .i_done      (i_done),
    .i_upd_valid (i_upd_valid),
    .i_upd_ch    (i_upd_ch),
    .o_ctx_rd_req(o_ctx_rd_req),
    .o_ctx_rd_ch (o_ctx_rd_ch),
    .i_ctx_rd_gnt(i_ctx_rd_gnt)
);
