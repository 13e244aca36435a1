// Properties of every grd_array_pair in a simulation
bind grd_array_pair grd_array_pair_props #(
    .NUM_PORTS   (NUM_PORTS),
    .ENABLE_GUARD(ENABLE_GUARD)
) u_array_pair_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_slot      (i_slot),
    .i_time      (i_time),
    .o_emit_valid(o_emit_valid),
    .o_emit_first(o_emit_first),
    .o_emit_tag  (o_emit_tag),
    .o_emit_index(o_emit_index),
    .o_active    (o_active),
    .o_time_valid(o_time_valid),
    .o_time      (o_time)
);
