// Properties of every grd_fifo in a simulation
bind grd_fifo grd_fifo_props #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_props (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .o_ready(o_ready),
    .i_data (i_data),
    .o_valid(o_valid),
    .i_ready(i_ready),
    .o_data (o_data),
    .o_count(o_count),
    .i_track('0)
);
