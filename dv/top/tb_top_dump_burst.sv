// Every channel's epoch in the same block, with the write channel held for 1 us at the first record
// of each burst; no dump record may be lost while the dump ring has room. The large build defines
// GRD_TOP_LARGE first.
module tb_top_dump_burst;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam int LEN = 256;
  localparam real CODE_RATE = 0.49;
  localparam int HOLD_CYCLES = 400;
  localparam int BURSTS = 6;

  bit consuming = 1;

  // START phase that puts the channel's first epoch exactly on sample epoch_at
  function automatic bit [63:0] start_phase(longint unsigned target, longint unsigned epoch_at, bit [47:0] rate);
    bit [127:0] span;
    bit [127:0] travel;
    span   = 128'(LEN) << 48;
    travel = 128'(epoch_at - target) * 128'(rate);
    return 64'(span - travel % span);
  endfunction

  initial begin
    longint unsigned now;
    longint unsigned base;
    longint unsigned epoch_at;
    longint unsigned w_end[NP];
    bit [47:0] rate;
    bit [31:0] value;

    watchdog_cycles = 400_000;
    #1;
    e2e_init(0);

    // One code length and one code rate on every channel, and vector control so that no loop
    // term moves an epoch: the epochs stay together, one burst of NC dumps every 522 samples
    rate = rate_word(CODE_RATE);
    for (int ch = 0; ch < NC; ch++) begin
      cfgs[ch] = default_cfg(ch % NP, 0, LEN);
      cfgs[ch].ctrl = CTRL_VECTOR;
      cfgs[ch].shift = test_rng.range(0, 3);
      write_shadow(ch, cfgs[ch]);
      cmds.shadow[ch] = to_shadow(cfgs[ch]);
    end
    anchor_ports();
    // Each START takes about 33 samples to issue
    base = ((anchor_w[0] + 3) & ~64'd3) + 48 * NC + 400;
    epoch_at = 256 * ((base >> 8) + 4) + 64;
    for (int ch = 0; ch < NC; ch++) begin
      longint unsigned target;
      target = base + 4 * ch;
      send(make_cmd(OP_START, ch, target, 48'(test_rng.range(-30000000, 30000000)), rate, 0,
                    48'(test_rng.next64()), start_phase(target, epoch_at, rate), 0),
           $sformatf("START channel %0d", ch));
      cmds.running[ch] = 1;
    end
    fork
      while (consuming) begin
        repeat (3000) @(posedge clk);
        if (consuming) ring_consume();
      end
    join_none

    // The write channel held for 1 us at the first record of every burst
    mem_hold_cycles = HOLD_CYCLES;
    wait_index(epoch_at + 522 * BURSTS + 256);
    mem_hold_cycles = 0;
    note($sformatf("write channel held %0d times for %0d cycles", mem_holds, HOLD_CYCLES));
    check(mem_holds >= BURSTS, $sformatf("testbench: %0d holds for %0d bursts", mem_holds, BURSTS));

    read_tb_now(now);
    repeat (3000) @(posedge clk);
    consuming = 0;
    ring_consume();
    rd(ring_reg(RING_DUMP, REG_RING_DROPS), value);
    check(value == 0, $sformatf("%0d dump records dropped while the dump ring had room", value));
    rd(ring_reg(RING_DUMP, REG_RING_STATUS), value);
    check(value[1:0] == 0, $sformatf("dump ring status 0x%h", value));
    run_models(w_end);
    for (int ch = 0; ch < NC; ch++) begin
      compare_channel(ch, 256 * ((now >> 8) - 3));
      check_invariants(ch);
    end
    note($sformatf("%0d dump records checked", ring_records));
    finish_test();
  end
endmodule
