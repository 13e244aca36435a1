// Properties of every grd_array_pair in a simulation
bind grd_array_pair grd_array_pair_props #(
    .NUM_PORTS(NUM_PORTS)
) u_array_pair_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_slot      (i_slot),
    .o_emit_valid(o_emit_valid),
    .o_emit_first(o_emit_first),
    .o_emit_tag  (o_emit_tag),
    .o_emit_index(o_emit_index)
);
