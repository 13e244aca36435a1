// Buffer overrun from a port running far above the engine's rate; commands to the stopped
// channels are refused without blocking the bus, and a new START brings them back
module tb_top_e2e_overrun;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam real FAST_PERIOD = 1.0e9 / 95.0e6;

  bit consuming = 1;

  initial begin
    longint unsigned base;
    longint unsigned now;
    longint unsigned w_end[NP];
    bit [31:0] value;
    bit [31:0] overrun_mask;
    int overruns;
    bit [1:0] resp;
    longint unsigned now_after;

    watchdog_cycles = 700_000;
    #1;
    e2e_init(1);
    anchor_ports();
    base = (anchor_w[0] + 3) & ~64'd3;
    for (int ch = 0; ch < NC; ch++) begin
      send(start_words(ch, base + 500 + 4 * (13 * ch % 29) + 20 * ch, 0.0), $sformatf("START channel %0d", ch));
      cmds.running[ch] = 1;
    end
    fork
      while (consuming) begin
        repeat (3000) @(posedge clk);
        if (consuming) ring_consume();
      end
    join_none
    wait_samples(0, 1500);

    // Port 0 at 95 Msps until channels are overrun
    wr(REG_IRQ_STATUS, 32'h3FFF);
    read_tb_now(now);
    smp_period[0] = FAST_PERIOD;
    wait_samples(0, 256 * 24);
    smp_period[0] = SMP_PERIOD / (1.0 + PPM * 1.0e-6);
    wait_samples(0, 600);
    read_tb_now(now_after);

    overruns = 0;
    overrun_mask = 0;
    for (int ch = 0; ch < NC; ch++) begin
      rd(ch_reg(ch, REG_CH_STATE), value);
      if (value[0] == 0) begin
        check(value[3:1] == STOP_OVERRUN && value[10] == 1,
              $sformatf("channel %0d stopped with CH_STATE 0x%h", ch, value));
        overruns++;
        overrun_mask[ch] = 1;
        runners[ch].stop_valid = 1;
        runners[ch].stop_block = now_after >> 8;
        run_settle[ch].push_back(256 * ((now >> 8) - 3));
        cmds.running[ch] = 0;
      end
    end
    note($sformatf("%0d channels overrun (mask 0x%h)", overruns, overrun_mask));
    check(overruns > 0, "no channel was overrun: the case was not exercised");
    rd_expect(port_reg(0, REG_DROP_COUNT), 0, "DROP_COUNT of port 0 at 95 Msps");
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_OVERRUN] == (overruns > 0), $sformatf("IRQ_OVERRUN %0d with %0d overruns", value[IRQ_OVERRUN], overruns));

    // Commands to the stopped channels: RATE refused, STOP taken, the bus keeps answering
    for (int ch = 0; ch < NC; ch++)
      if (overrun_mask[ch]) begin
        read_tb_now(now);
        send(make_cmd(OP_RATE, ch, (now + 4000) & ~64'd3, 0, rate_word(sat_rho[ch % 8]), 0, 0, 0, 0), "RATE to an overrun channel", 0);
        send(make_cmd(OP_STOP, ch, 0, 0, 0, 0, 0, 0, 0), "STOP to an overrun channel");
        wr(ch_reg(ch, REG_CH_STATE), 32'h400);
        rd(ch_reg(ch, REG_CH_STATE), value);
        check(value[10] == 0, $sformatf("channel %0d OVERRUN not cleared by W1C (0x%h)", ch, value));
      end
    axil_write(REG_SCRATCH, 32'h0000_0F0F, resp);
    check(resp == AXI_RESP_OKAY, "SCRATCH write after the refused commands");

    // New STARTs bring the overrun channels back
    read_tb_now(now);
    for (int ch = 0; ch < NC; ch++)
      if (overrun_mask[ch]) begin
        send(start_words(ch, ((now + 800) & ~64'd3) + 64'(8 * ch), 0.0), $sformatf("START of overrun channel %0d", ch));
        cmds.running[ch] = 1;
      end
    wait_samples(0, 5000);
    read_tb_now(now);
    repeat (3000) @(posedge clk);
    consuming = 0;
    ring_consume();
    run_models(w_end);
    for (int ch = 0; ch < NC; ch++) begin
      compare_channel(ch, 256 * ((now >> 8) - 3));
      check_invariants(ch);
    end
    note($sformatf("%0d dump records checked", ring_records));
    finish_test();
  end
endmodule
