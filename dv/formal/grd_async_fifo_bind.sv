// Properties of every grd_async_fifo in a simulation
bind grd_async_fifo grd_async_fifo_props #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_async_fifo_props (
    .i_wr_clk      (i_wr_clk),
    .i_wr_rst_n    (i_wr_rst_n),
    .i_wr_valid    (i_wr_valid),
    .o_wr_ready    (o_wr_ready),
    .i_wr_data     (i_wr_data),
    .o_wr_peer_down(o_wr_peer_down),
    .i_rd_clk      (i_rd_clk),
    .i_rd_rst_n    (i_rd_rst_n),
    .o_rd_valid    (o_rd_valid),
    .i_rd_ready    (i_rd_ready),
    .o_rd_data     (o_rd_data),
    .o_rd_peer_down(o_rd_peer_down),
    .i_track       ('0)
);
