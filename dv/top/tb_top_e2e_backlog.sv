// Every channel on one port run faster than the engine keeps up with, so channels build a backlog
// of complete blocks; each block must still be consumed exactly once and in order
module tb_top_e2e_backlog;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam real FAST_PERIOD = 1.0e9 / 80.0e6;

  bit consuming = 1;
  int max_backlog = 0;
  int backlog_channel = -1;

  initial begin
    longint unsigned base;
    longint unsigned now;
    longint unsigned w_end[NP];
    bit [31:0] value;

    watchdog_cycles = 600_000;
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

    // Port 0 at 80 Msps for about six blocks, watching how far channels fall behind
    smp_period[0] = FAST_PERIOD;
    for (int k = 0; k < 12; k++) begin
      wait_samples(0, 128);
      read_tb_now(now);
      for (int ch = NC - 1; ch >= NC - 4; ch--) begin
        rd(ch_reg(ch, REG_CH_BLOCK), value);
        if (int'((now >> 8) - 64'(value)) > max_backlog) begin
          max_backlog = int'((now >> 8) - 64'(value));
          backlog_channel = ch;
        end
      end
    end
    smp_period[0] = SMP_PERIOD / (1.0 + PPM * 1.0e-6);
    note($sformatf("largest backlog seen: %0d blocks behind the write index on channel %0d", max_backlog,
                   backlog_channel));
    check(max_backlog >= 2, "no channel had two complete blocks waiting: the case was not exercised");

    wait_samples(0, 4000);
    rd_expect(port_reg(0, REG_DROP_COUNT), 0, "DROP_COUNT of port 0 at 80 Msps");
    for (int ch = 0; ch < NC; ch++) begin
      rd(ch_reg(ch, REG_CH_STATE), value);
      check(value[0] == 1 && value[10] == 0, $sformatf("channel %0d CH_STATE 0x%h after the fast stretch", ch, value));
    end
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
