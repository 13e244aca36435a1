// Properties of grd_dma in a simulation
bind grd_dma grd_dma_props u_dma_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_dump_valid(i_dump_valid),
    .o_dump_ready(o_dump_ready),
    .i_meas_valid(i_meas_valid),
    .o_meas_ready(o_meas_ready),
    .i_acq_valid (i_acq_valid),
    .o_acq_ready (o_acq_ready),
    .i_ring_cfg  (i_ring_cfg),
    .o_ring_full (o_ring_full),
    .o_m_awvalid (o_m_awvalid),
    .i_m_awready (i_m_awready),
    .o_m_awid    (o_m_awid),
    .o_m_awlen   (o_m_awlen),
    .o_m_wvalid  (o_m_wvalid),
    .i_m_wready  (i_m_wready),
    .o_m_wlast   (o_m_wlast),
    .i_m_bvalid  (i_m_bvalid),
    .i_m_bid     (i_m_bid)
);
