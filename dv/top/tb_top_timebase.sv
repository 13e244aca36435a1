// Time base of the small build: tic period limits, tic and PPS timing against the sample index
module tb_top_timebase;
  `include "grd_top_harness.svh"

  // Ingest latency allowed from a sample edge to the time base counting it, in sample periods
  localparam int LATENCY_SAMPLES = 3;

  longint unsigned anchor_edge;
  longint unsigned anchor_w;
  grd_timebase_model tbm;

  function automatic longint unsigned edge_of(longint unsigned index);
    return anchor_edge + (index - anchor_w);
  endfunction

  // An event caused by T reaching index must follow the edge of sample index - 1
  task automatic check_follows(longint unsigned event_cycle, longint unsigned index, string what);
    longint unsigned edge_cycle;
    edge_cycle = smp_log[0][edge_of(index - 1)].core_cycle;
    if (event_cycle <= edge_cycle ||
        event_cycle > edge_cycle + longint'($ceil(LATENCY_SAMPLES * SMP_PERIOD / CORE_PERIOD)))
      fail($sformatf("%s at cycle %0d, sample %0d was taken at cycle %0d", what, event_cycle,
                     index - 1, edge_cycle));
  endtask

  task automatic tic_period_write(bit [31:0] value);
    bit [1:0] resp;
    bit ok;
    ok = grd_timebase_model::tic_period_ok(value);
    axil_write(REG_TIC_PERIOD, value, resp);
    check(resp == (ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR),
          $sformatf("TIC_PERIOD write %0d answered %0d", value, resp));
    if (ok) tbm.tic_period = value;
    rd_expect(REG_TIC_PERIOD, 32'(tbm.tic_period), $sformatf("TIC_PERIOD after writing %0d", value));
  endtask

  task automatic tic_next_write(longint unsigned value);
    wr(REG_TIC_NEXT_LO, value[31:0]);
    wr(REG_TIC_NEXT_HI, value[63:32]);
    tbm.set_tic_next(value);
  endtask

  task automatic tb_ctrl_write(bit [31:0] value);
    wr(REG_TB_CTRL, value);
    tbm.tic_en = value[4];
    tbm.pps_en = value[5];
  endtask

  // Time base registers against the model at the current T
  task automatic check_timebase(string what);
    longint unsigned now;
    bit [63:0] value64;
    read_tb_now(now);
    void'(tbm.advance(now));
    rd_expect(REG_TIC_COUNT, tbm.tic_count, {what, ": TIC_COUNT"});
    rd64(REG_TIC_NEXT_LO, value64);
    check(value64 == tbm.tic_next, $sformatf("%s: TIC_NEXT %0d, expected %0d", what, value64, tbm.tic_next));
    rd64(REG_PPS_NEXT_LO, value64);
    check(value64 == tbm.pps_next, $sformatf("%s: PPS_NEXT %0d, expected %0d", what, value64, tbm.pps_next));
  endtask

  initial begin
    longint unsigned w[NP];
    longint unsigned now;
    longint unsigned tic_index;
    longint unsigned pps_index;
    bit [63:0] value64;
    bit [31:0] value;
    longint unsigned duration;
    int width;

    watchdog_cycles = 1_100_000;
    tbm = new();
    #1;
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);

    // Period limits
    tic_period_write(32736);
    tic_period_write(3273600);
    tic_period_write(32732);
    tic_period_write(3273604);
    tic_period_write(0);
    tic_period_write(40002);
    tic_period_write(40000);

    // TIC_NEXT low bits
    tic_next_write(64'h0001_0003);
    rd_expect(REG_TIC_NEXT_LO, 32'(tbm.tic_next), "TIC_NEXT low bits forced to zero");

    // Anchor, then a tic at the maximum period and a PPS pulse
    smp_pause();
    read_write_indexes(32'h0, w);
    anchor_edge = smp_edges[0];
    anchor_w = w[0];
    tic_index = (w[0] + 1000) & ~64'd3;
    pps_index = w[0] + 2001;
    width = 150;
    tic_period_write(3273600);
    tic_next_write(tic_index);
    wr(REG_PPS_NEXT_LO, pps_index[31:0]);
    wr(REG_PPS_NEXT_HI, pps_index[63:32]);
    wr(REG_PPS_WIDTH, width);
    tbm.pps_next = pps_index;
    tbm.pps_width = width;
    wr(REG_IRQ_ENABLE, 32'(1) << IRQ_TIC);
    tb_ctrl_write(32'h30);
    irq_rise.delete();
    pps_rise.delete();
    pps_fall.delete();
    smp_resume();

    wait_samples(0, 1300);
    check(irq_rise.size() == 1, $sformatf("%0d interrupt rises for one tic", irq_rise.size()));
    if (irq_rise.size() != 0) check_follows(irq_rise[0], tic_index, "tic interrupt");
    check_timebase("after a tic at the maximum period");
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_TIC], "IRQ_TIC not set");
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_TIC);

    // PPS at its index, for its width, then re-armed a second later
    wait_samples(0, 1000);
    check(pps_rise.size() == 1 && pps_fall.size() == 1,
          $sformatf("%0d PPS rises and %0d falls", pps_rise.size(), pps_fall.size()));
    if (pps_rise.size() == 1 && pps_fall.size() == 1) begin
      check_follows(pps_rise[0], pps_index, "PPS rise");
      check_follows(pps_fall[0], pps_index + 64'(width), "PPS fall");
      duration = pps_fall[0] - pps_rise[0];
      if (real'(duration) < width * SMP_PERIOD / CORE_PERIOD - 6.0 ||
          real'(duration) > width * SMP_PERIOD / CORE_PERIOD + 6.0)
        fail($sformatf("PPS high for %0d cycles, %0d samples are %0.1f", duration, width,
                       width * SMP_PERIOD / CORE_PERIOD));
    end
    check_timebase("after the PPS pulse");

    // Two tics at the minimum period
    read_tb_now(now);
    tic_period_write(32736);
    tic_index = (now + 1200) & ~64'd3;
    tic_next_write(tic_index);
    irq_rise.delete();
    wait_samples(0, 1500);
    check(irq_rise.size() == 1, $sformatf("%0d interrupt rises for the tic at %0d", irq_rise.size(), tic_index));
    if (irq_rise.size() == 1) check_follows(irq_rise[0], tic_index, "first tic at the minimum period");
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_TIC);
    check_timebase("after the first tic at the minimum period");
    wait_samples(0, 32736);
    check(irq_rise.size() == 2, $sformatf("%0d interrupt rises after one period", irq_rise.size()));
    if (irq_rise.size() == 2) check_follows(irq_rise[1], tic_index + 32736, "second tic");
    check_timebase("after one period");

    // Tic off: no more tics
    tb_ctrl_write(32'h20);
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_TIC);
    read_tb_now(now);
    tic_index = (now + 400) & ~64'd3;
    tic_next_write(tic_index);
    wait_samples(0, 600);
    check_timebase("with TIC_EN clear");

    finish_test();
  end
endmodule
