// Properties of every grd_ingest in a simulation
bind grd_ingest grd_ingest_up_props #(
    .NUM_PORTS(NUM_PORTS)
) u_ingest_up_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_head_up   (port_head_up[NUM_PORTS-1:0]),
    .i_s1_valid  (s1_valid_r),
    .i_s1_port   (s1_port_r),
    .i_s1_realign(s1_realign_r),
    .i_arr_active(arr_active),
    .i_port_up   (i_port_up)
);
