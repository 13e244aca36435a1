// Sample path of the small build: reset values, index, time mark, histogram, DC removal, blanking
module tb_top_smp_basic;
  `include "grd_top_harness.svh"

  grd_frontend_model fe;

  // Held: port models take the samples since the last hold, then the registers are compared
  longint unsigned seg_first[NP];

  task automatic segment_end();
    for (int p = 0; p < NP; p++) begin
      feed_port(fe.ports[p], p, seg_first[p], smp_edges[p]);
      seg_first[p] = smp_edges[p];
    end
  endtask

  task automatic check_port_counters(int p, string what);
    grd_port_model m;
    bit [31:0] value;
    m = fe.ports[p];
    rd_expect(port_reg(p, REG_BLANK_COUNT), m.blank_count, {what, " BLANK_COUNT"});
    rd_expect(port_reg(p, REG_DC_EST), m.dc_est(), {what, " DC_EST"});
    rd_expect(port_reg(p, REG_HIST_SEQ), m.hist_seq, {what, " HIST_SEQ"});
    rd_expect(port_reg(p, REG_DROP_COUNT), 0, {what, " DROP_COUNT"});
    rd(port_reg(p, REG_PORT_STATUS), value);
    check(value[0] == 1 && value[1] == 0, $sformatf("%s port %0d status 0x%h", what, p, value));
    for (int k = 0; k < HIST_BINS; k++)
      rd_expect(port_reg(p, REG_HIST_BIN + 16'(4 * k)), m.hist_bank[k],
                $sformatf("%s port %0d bin %0d", what, p, k));
  endtask

  initial begin
    longint unsigned w[NP];
    longint unsigned anchor_edge[NP];
    longint unsigned anchor_w[NP];
    longint unsigned mark_expected;
    bit [63:0] value64;
    bit [31:0] value;
    int mark_edges[$];

    watchdog_cycles = 400_000;
    fe = new(NP);
    #1;
    gen.noise_sigma[0] = 5.0;
    gen.noise_sigma[1] = 3.0;
    void'(gen.add_sat(0, 1, 1023, 2.0, 1200.0));
    void'(gen.add_sat(1, 2, 1023, 2.0, -800.0));

    bring_up();

    // Reset values
    rd_expect(REG_ID, 32'h4752_4430, "ID");
    rd_expect(REG_BUILD, {12'h0, 4'd11, 4'd1, 8'd24, 4'd2}, "BUILD");
    rd_expect(REG_TIC_PERIOD, 32736, "TIC_PERIOD reset");
    rd_expect(REG_TIC_NEXT_LO, 32736, "TIC_NEXT reset");
    rd_expect(REG_TIC_NEXT_HI, 0, "TIC_NEXT_HI reset");
    rd_expect(REG_PPS_WIDTH, 3273600, "PPS_WIDTH reset");
    rd_expect(REG_TB_CTRL, 0, "TB_CTRL reset");
    rd_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE reset");
    for (int p = 0; p < NP; p++) begin
      rd_expect(port_reg(p, REG_PORT_CTRL), 0, "PORT_CTRL reset");
      rd_expect(port_reg(p, REG_HIST_WINDOW), 0, "HIST_WINDOW reset");
    end

    // Both ports come up after the core reset, aligned
    for (int p = 0; p < NP; p++) wait_port_up(p);
    rd_expect(REG_TB_STATUS, 32'h4, "TB_STATUS after bring-up", 32'h7);
    wait_samples(0, 200);

    // Anchor the indexes of both ports and set up the first segment
    smp_pause();
    read_write_indexes(32'h0, w);
    check_aligned(0, w[0], 1, w[1], "after core reset");
    for (int p = 0; p < NP; p++) begin
      anchor_edge[p] = smp_edges[p];
      anchor_w[p] = w[p];
      fe.ports[p].come_up(w[p]);
      seg_first[p] = smp_edges[p];
    end
    wr(port_reg(0, REG_HIST_WINDOW), 500);
    wr(port_reg(1, REG_HIST_WINDOW), 333);
    fe.ports[0].set_hist_window(500);
    fe.ports[1].set_hist_window(333);
    smp_resume();

    // Time mark on the reference port
    wait_samples(0, 100);
    mark_pulse(0, 3);
    wait_samples(0, 1400);
    smp_pause();
    segment_end();
    mark_expected = 0;
    for (longint unsigned e = anchor_edge[0]; e < smp_edges[0]; e++)
      if (smp_log[0][e].mark) mark_expected = anchor_w[0] + (e - anchor_edge[0]);
    check(mark_expected != 0, "testbench: no marked sample in the log");
    rd64(REG_MARK_LO, value64);
    check(value64 == mark_expected, $sformatf("MARK %0d, expected %0d", value64, mark_expected));
    rd_expect(REG_MARK_COUNT, 1, "MARK_COUNT");
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_TIME_MARK], "IRQ_TIME_MARK not set by the mark");
    read_tb_now(value64);
    check(value64 == fe.ports[0].w, $sformatf("TB_NOW %0d, model W %0d", value64, fe.ports[0].w));
    for (int p = 0; p < NP; p++) check_port_counters(p, "histogram");

    // Mark on port 1 as reference
    wr(REG_TB_CTRL, 32'h1);
    smp_resume();
    wait_samples(1, 50);
    mark_pulse(1, 2);
    wait_samples(1, 50);
    smp_pause();
    segment_end();
    mark_expected = 0;
    for (longint unsigned e = anchor_edge[1]; e < smp_edges[1]; e++)
      if (smp_log[1][e].mark) mark_expected = anchor_w[1] + (e - anchor_edge[1]);
    rd64(REG_MARK_LO, value64);
    check(value64 == mark_expected, $sformatf("port 1 MARK %0d, expected %0d", value64, mark_expected));
    rd_expect(REG_MARK_COUNT, 2, "MARK_COUNT on port 1");
    wr(REG_TB_CTRL, 32'h0);

    // DC removal and blanking on port 0, blanking at the exact level on port 1
    gen.dc_i[0] = 3.0;
    gen.dc_q[0] = -2.5;
    gen.pulse_amp[0] = 30.0;
    gen.pulse_period[0] = 20.0e-6;
    gen.pulse_width[0] = 1.0e-6;
    wr(port_reg(0, REG_PORT_CTRL), 32'h0000_0131);
    fe.ports[0].set_port_ctrl(32'h0000_0131);
    wr(port_reg(0, REG_BLANK_THR), 9000);
    fe.ports[0].blank_thr = 9000;
    wr(port_reg(1, REG_PORT_CTRL), 32'h0000_0100);
    fe.ports[1].set_port_ctrl(32'h0000_0100);
    wr(port_reg(1, REG_BLANK_THR), 7168);
    fe.ports[1].blank_thr = 7168;
    smp_resume();
    wait_samples(0, 1500);
    smp_pause();
    segment_end();
    for (int p = 0; p < NP; p++) check_port_counters(p, "blank at level 7");
    check(fe.ports[1].blank_count > 0, "testbench: no sample reached level 7 on port 1");

    // One unit above the level: level-7 samples pass on port 1
    wr(port_reg(1, REG_BLANK_THR), 7169);
    fe.ports[1].blank_thr = 7169;
    wr(port_reg(0, REG_PORT_CTRL), 32'h0000_0171);
    fe.ports[0].set_port_ctrl(32'h0000_0171);
    smp_resume();
    wait_samples(0, 1500);
    smp_pause();
    segment_end();
    for (int p = 0; p < NP; p++) check_port_counters(p, "blank above level 7");

    // DC removal off holds the estimate at zero; a zero threshold blanks every sample; a zero
    // window stops the histogram
    wr(port_reg(0, REG_PORT_CTRL), 32'h0);
    fe.ports[0].set_port_ctrl(32'h0);
    wr(port_reg(1, REG_BLANK_THR), 0);
    fe.ports[1].blank_thr = 0;
    wr(port_reg(1, REG_HIST_WINDOW), 0);
    fe.ports[1].set_hist_window(0);
    smp_resume();
    wait_samples(0, 300);
    smp_pause();
    segment_end();
    for (int p = 0; p < NP; p++) check_port_counters(p, "DC off, zero threshold, histogram stopped");
    smp_resume();

    finish_test();
  end
endmodule
