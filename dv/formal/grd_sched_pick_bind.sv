// Properties of every grd_sched_pick in a simulation
bind grd_sched_pick grd_sched_pick_props #(
    .NUM_PORTS(NUM_PORTS),
    .CPE      (CPE)
) u_sched_pick_props (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_wr_index        (i_wr_index),
    .i_time            (i_time),
    .i_gate_valid      (i_gate_valid),
    .i_gate_blk        (i_gate_blk),
    .i_run             (i_run),
    .i_next_blk        (i_next_blk),
    .i_run_port        (i_run_port),
    .i_hold            (i_hold),
    .i_queue_count     (i_queue_count),
    .i_queue_head_start(i_queue_head_start),
    .i_queue_head_blk  (i_queue_head_blk),
    .i_shadow_port     (i_shadow_port),
    .i_idle            (i_idle),
    .o_pick_valid      (o_pick_valid),
    .o_pick            (o_pick),
    .o_pick_local      (o_pick_local),
    .o_lim_blk         (o_lim_blk)
);
