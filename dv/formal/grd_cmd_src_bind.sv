// Properties of grd_cmd_src in a simulation
bind grd_cmd_src grd_cmd_src_props u_cmd_src_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_handoff_valid(i_handoff_valid),
    .o_handoff_ready(o_handoff_ready),
    .i_handoff_cmd  (i_handoff_cmd),
    .o_handoff_rsp  (o_handoff_rsp),
    .i_ring_valid   (i_ring_valid),
    .o_ring_ready   (o_ring_ready),
    .i_ring_cmd     (i_ring_cmd),
    .o_ring_rsp     (o_ring_rsp),
    .o_cmd_valid    (o_cmd_valid),
    .i_cmd_ready    (i_cmd_ready),
    .o_cmd          (o_cmd),
    .i_cmd_rsp      (i_cmd_rsp),
    .i_track        ('0)
);
