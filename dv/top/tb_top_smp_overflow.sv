// FIFO overflow from a fast front-end clock on the reference port: erased samples keep its index
// exact, and the other ports, which fall more than a block behind T, come back re-aligned
module tb_top_smp_overflow;
  `include "grd_top_harness.svh"

  task automatic read_port(int p, output bit [31:0] seq, output bit [31:0] drops);
    rd(port_reg(p, REG_HIST_SEQ), seq);
    rd(port_reg(p, REG_DROP_COUNT), drops);
  endtask

  initial begin
    longint unsigned w0[NP];
    longint unsigned w1[NP];
    longint unsigned e0[NP];
    longint unsigned e1[NP];
    bit [31:0] seq0[NP];
    bit [31:0] seq1[NP];
    bit [31:0] drop0[NP];
    bit [31:0] drop1[NP];
    bit [31:0] down0[NP];
    bit [31:0] value;
    bit [63:0] mark;
    longint unsigned mark_expected;
    longint unsigned edges;
    longint unsigned real_samples;
    longint unsigned dropped;

    watchdog_cycles = 300_000;
    #1;
    gen.noise_sigma[0] = 4.0;
    gen.noise_sigma[1] = 4.0;
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    wr(REG_IRQ_ENABLE, 32'(1) << IRQ_FIFO_OVERFLOW);
    // One-sample windows make HIST_SEQ count the real samples
    for (int p = 0; p < NP; p++) wr(port_reg(p, REG_HIST_WINDOW), 1);
    wait_samples(0, 100);

    for (int fast = 0; fast < NP; fast++) begin
      smp_pause();
      read_write_indexes(32'(fast), w0);
      for (int p = 0; p < NP; p++) begin
        e0[p] = smp_edges[p];
        read_port(p, seq0[p], drop0[p]);
        rd(port_reg(p, REG_DOWN_COUNT), down0[p]);
      end
      check(irq == 1'b0, "o_irq high before any overflow");
      smp_resume();

      // Burst at 250 MHz on one port
      wait_samples(fast, 100);
      smp_period[fast] = 4.0;
      wait_samples(fast, 700);
      smp_period[fast] = SMP_PERIOD;
      // Erased samples go in at the ingest rate, so the FIFO keeps dropping for a while
      wait_samples(fast, 1200);
      mark_pulse(fast, 3);
      wait_samples(fast, 100);

      smp_pause();
      read_write_indexes(32'(fast), w1);
      for (int p = 0; p < NP; p++) begin
        e1[p] = smp_edges[p];
        read_port(p, seq1[p], drop1[p]);
      end

      // The burst moves T about 600 samples ahead of the other ports, so the drift check takes
      // each of them down at least once and it comes back within a block of T
      for (int p = 0; p < NP; p++) begin
        edges = e1[p] - e0[p];
        real_samples = 64'(seq1[p] - seq0[p]);
        dropped = 64'(drop1[p] - drop0[p]);
        if (p == fast)
          check(w1[p] - w0[p] == edges,
                $sformatf("port %0d: W advanced %0d over %0d sample periods (%0d drops)", p,
                          w1[p] - w0[p], edges, dropped));
        else
          check(w1[p] <= w1[fast] + 256 && w1[fast] <= w1[p] + 256,
                $sformatf("port %0d: W %0d more than a block from T %0d after the burst", p, w1[p], w1[fast]));
        check(real_samples + dropped == edges,
              $sformatf("port %0d: %0d real samples and %0d drops over %0d edges", p, real_samples,
                        dropped, edges));
        if (p == fast) check(dropped > 100, $sformatf("port %0d: only %0d drops at 250 MHz", p, dropped));
        else check(dropped == 0, $sformatf("port %0d dropped %0d at the nominal rate", p, dropped));
        rd(port_reg(p, REG_DOWN_COUNT), value);
        check((p == fast) ? value[15:0] == down0[p][15:0] : value[15:0] != down0[p][15:0],
              $sformatf("port %0d: DOWN_COUNT %0d to %0d over the burst on port %0d", p, down0[p][15:0],
                        value[15:0], fast));
        rd(port_reg(p, REG_PORT_STATUS), value);
        check(value[3:0] == ((p == fast) ? 4'h3 : 4'hD),
              $sformatf("port %0d PORT_STATUS 0x%h after the burst on port %0d", p, value, fast));
      end

      // The marked sample's index counts every sample period of the burst
      mark_expected = 0;
      for (longint unsigned e = e0[fast]; e < e1[fast]; e++)
        if (smp_log[fast][e].mark) mark_expected = w0[fast] + (e - e0[fast]);
      rd64(REG_MARK_LO, mark);
      rd(REG_MARK_COUNT, value);
      note($sformatf("port %0d: W %0d to %0d over edges %0d to %0d, drops %0d, MARK %0d (count %0d)", fast, w0[fast],
                     w1[fast], e0[fast], e1[fast], drop1[fast] - drop0[fast], mark, value));
      check(mark == mark_expected, $sformatf("MARK %0d after the burst, expected %0d", mark, mark_expected));

      rd(REG_IRQ_STATUS, value);
      check(value[IRQ_FIFO_OVERFLOW], "IRQ_FIFO_OVERFLOW not set");
      check(irq == 1'b1, "o_irq low with FIFO_OVERFLOW enabled and set");

      rd(REG_IRQ_STATUS, value);
      check(value[IRQ_PORT_DOWN], "IRQ_PORT_DOWN not set by the drift downs");

      // W1C of the sticky bits
      wr(REG_IRQ_STATUS, (32'(1) << IRQ_FIFO_OVERFLOW) | (32'(1) << IRQ_PORT_DOWN));
      wr(port_reg(fast, REG_PORT_STATUS), 32'h2);
      rd(port_reg(fast, REG_PORT_STATUS), value);
      check(value[1] == 0, "OVERFLOW not cleared by W1C");
      for (int p = 0; p < NP; p++)
        if (p != fast) begin
          wr(port_reg(p, REG_PORT_STATUS), 32'h8);
          rd(port_reg(p, REG_PORT_STATUS), value);
          check(value[3:0] == 4'h5, $sformatf("port %0d DRIFT not cleared by W1C (0x%h)", p, value));
          wr(port_reg(p, REG_PORT_STATUS), 32'h4);
        end
      rd(REG_IRQ_STATUS, value);
      check(value[IRQ_FIFO_OVERFLOW] == 0, "IRQ_FIFO_OVERFLOW not cleared by W1C");
      repeat (3) @(posedge clk);
      check(irq == 1'b0, "o_irq still high after the clear");
      wr(REG_TB_CTRL, 32'h0);
      smp_resume();
      wait_samples(0, 50);
    end

    finish_test();
  end
endmodule
