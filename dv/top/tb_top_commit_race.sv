// Commits frozen by a tic that falls just after a pass of the channel was set up, with the
// ports one sample apart; the large build defines GRD_TOP_LARGE first
module tb_top_commit_race;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam int ROUNDS = 6;
  localparam int PER_ROUND = 4;
  localparam int LEN = 256;
  localparam real CODE_RATE = 0.49;

  // Per round the tic's offset from the start of a block (256 is the first sample of the
  // next one), the reference port and how far port 1 runs ahead of port 0, and per channel
  // its epoch against the tic. With reference 0 the channels' blocks complete before the
  // time base reaches them, and with reference 1 after. A tic on a block's first sample
  // falls just after the pass over the block before it was set up, and an epoch on the tic
  // closes its integration at that pass boundary. In rounds 1, 2 and 4 the tic lies four
  // samples before the end of its block and port 1 leads by a little over four samples, so
  // the channels' block is complete less than one sample before the tic fires: a pass built
  // as soon as its block is complete would miss the freeze and switch an epoch late. The
  // channels are the highest-numbered ones, which a freeze that walks the channels reaches
  // last.
  localparam int TIC_OFS[ROUNDS] = '{256, 252, 252, 252, 252, 256};
  localparam int REF_OF[ROUNDS] = '{0, 0, 0, 0, 0, 1};
  localparam real LEAD_OF[ROUNDS] = '{0.95, 4.05, 4.45, 0.9, 4.85, 0.8};
  localparam int EPOCH_OFS[PER_ROUND] = '{0, 1, 3, -1};

  bit consuming = 1;
  longint unsigned tic_of[NC];
  longint unsigned epoch_of[NC];

  // Stop port p's clock after its next edge and restart it so that its next edge comes
  // the given number of sample periods late: its index falls that far behind the other port
  task automatic delay_port(int p, real periods);
    real due;
    longint unsigned seen;
    seen = smp_edges[p];
    wait (smp_edges[p] != seen);
    @(negedge smp_clk[p]);
    #0.1;
    due = smp_next_due[p] + smp_pause_total;
    smp_run[p] = 0;
    #(due + smp_period[p] * (periods - smp_phase[p]) - $realtime);
    smp_run[p] = 1;
  endtask

  // Port 1 to within 0.05 samples of the given lead over port 0
  task automatic set_lead(real lead);
    real offset;
    port_offset(offset);
    for (int k = 0; k < 4 && (offset < lead - 0.05 || offset > lead + 0.05); k++) begin
      if (offset < lead) delay_port(0, lead - offset);
      else delay_port(1, offset - lead);
      port_offset(offset);
    end
    note($sformatf("port 1 runs %0.2f samples ahead of port 0", offset));
    check(offset >= lead - 0.05 && offset <= lead + 0.05, $sformatf(
          "testbench: port 1 not %0.2f samples ahead", lead));
  endtask

  task automatic port_offset(output real offset);
    longint unsigned w[NP];
    smp_pause();
    read_write_indexes(32'h0, w);
    offset = index_offset(0, w[0], 1, w[1]);
    smp_resume();
  endtask

  // START phase that puts the channel's second epoch exactly on sample epoch_at
  function automatic bit [63:0] start_phase(longint unsigned target, longint unsigned epoch_at,
                                            bit [47:0] rate);
    bit [127:0] span;
    bit [127:0] travel;
    span   = 128'(LEN) << 48;
    travel = 128'(epoch_at - target) * 128'(rate);
    return 64'(2 * span - travel + 128'(test_rng.range(0, 1000000)) % 128'(rate));
  endfunction

  function automatic grd_tb_cfg_t first_cfg(int port);
    grd_tb_cfg_t c;
    c = default_cfg(port, 0, LEN);
    c.shift = test_rng.range(0, 3);
    return c;
  endfunction

  // New taps, shift and integration length, so that the switch shows in every field
  function automatic grd_tb_cfg_t next_cfg(grd_tb_cfg_t c);
    c.shift = (c.shift + 3) % 8;
    c.int_epochs = 2;
    for (int j = 0; j < TAPS; j++) c.code_ofs[j] = (j - 4) * test_rng.range(20, 90);
    return c;
  endfunction

  function automatic int channel_of(int r, int j);
    return NC - 1 - (r * PER_ROUND + j);
  endfunction

  task automatic round(int r);
    longint unsigned now;
    longint unsigned block;
    longint unsigned tic;
    longint unsigned last_start;
    bit [47:0] rate;
    bit [31:0] arm[4];
    bit [31:0] value;
    int ref_port;
    ref_port = REF_OF[r];
    set_lead(LEAD_OF[r]);
    wr(REG_TB_CTRL, 32'(ref_port));
    read_tb_now(now);
    block = (now >> 8) + 7;
    tic = 256 * block + longint'(TIC_OFS[r]);
    rate = rate_word(CODE_RATE);
    last_start = 0;
    arm = '{default: 0};
    note($sformatf(
         "round %0d: reference port %0d, tic at %0d (offset %0d in block %0d)",
         r,
         ref_port,
         tic,
         TIC_OFS[r],
         block
         ));

    // Channels on the port away from the reference, STARTed two epochs before their own
    // epoch near the tic
    for (int j = 0; j < PER_ROUND; j++) begin
      int ch;
      longint unsigned target;
      grd_cmd_words_t words;
      ch = channel_of(r, j);
      cfgs[ch] = first_cfg(1 - ref_port);
      write_shadow(ch, cfgs[ch]);
      cmds.shadow[ch] = to_shadow(cfgs[ch]);
      epoch_of[ch] = 64'(longint'(tic) + longint'(EPOCH_OFS[j]));
      tic_of[ch] = tic;
      target = (epoch_of[ch] - 800) & ~64'd3;
      if (target > last_start) last_start = target;
      words = make_cmd(
          OP_START,
          ch,
          target,
          48'(test_rng.range(
              -40000000, 40000000
          )),
          rate,
          0,
          48'(test_rng.next64()),
          start_phase(
              target, epoch_of[ch], rate
          ),
          0
      );
      send(words, $sformatf("START channel %0d", ch));
      cmds.running[ch] = 1;
      arm[ch/32] |= 32'd1 << (ch % 32);
    end

    // Once the STARTs have taken effect: new shadows, the arm and the tic
    do read_tb_now(now); while (now < last_start + 300);
    for (int j = 0; j < PER_ROUND; j++) begin
      int ch;
      grd_tb_cfg_t c;
      ch = channel_of(r, j);
      rd(ch_reg(ch, REG_CH_STATE), value);
      check(value[0] == 1, $sformatf(
            "channel %0d not running before the commit: CH_STATE 0x%h", ch, value));
      c = next_cfg(cfgs[ch]);
      write_shadow(ch, c);
      runners[ch].commit_valid = 1;
      runners[ch].commit_tic   = tic;
      runners[ch].commit_cfg   = to_chan_cfg(c);
    end
    for (int word = 0; word < 4; word++)
      if (arm[word] != 0) wr(REG_COMMIT_ARM + 16'(4 * word), arm[word]);
    wr(REG_TIC_NEXT_LO, tic[31:0]);
    wr(REG_TIC_NEXT_HI, tic[63:32]);
    wr(REG_TB_CTRL, 32'h10 | 32'(ref_port));
    read_tb_now(now);
    check(now + 64 < tic, $sformatf("testbench: tic %0d armed too late, T is %0d", tic, now));
    do read_tb_now(now); while (now < tic + 700);
    wr(REG_TB_CTRL, 32'(ref_port));
  endtask

  initial begin
    longint unsigned now;
    longint unsigned w_end[NP];
    real offset;
    int commits;

    watchdog_cycles = 900_000;
    #1;
    e2e_init(0);
    anchor_ports();

    port_offset(offset);
    note($sformatf("port 1 starts %0.2f samples ahead of port 0", offset));

    fork
      while (consuming) begin
        repeat (3000) @(posedge clk);
        if (consuming) ring_consume();
      end
    join_none

    for (int r = 0; r < ROUNDS; r++) round(r);

    read_tb_now(now);
    repeat (3000) @(posedge clk);
    consuming = 0;
    ring_consume();
    run_models(w_end);
    commits = 0;
    for (int ch = NC - ROUNDS * PER_ROUND; ch < NC; ch++) begin
      longint unsigned expected;
      longint unsigned seen;
      expected = 0;
      seen = 0;
      for (int k = 0; k < runners[ch].dumps.size(); k++)
      if (runners[ch].dumps[k].flags[DFLAG_COMMIT]) expected = runners[ch].dumps[k].index;
      for (int k = 0; k < got[ch].size(); k++)
      if (got[ch][k].flags[DFLAG_COMMIT]) seen = got[ch][k].index;
      note($sformatf(
           "channel %0d on port %0d: tic %0d, epoch %0d, switch expected at %0d, seen at %0d",
           ch,
           cfgs[ch].port,
           tic_of[ch],
           epoch_of[ch],
           expected,
           seen
           ));
      check(expected != 0, $sformatf("testbench: the model has no switch on channel %0d", ch));
      check(seen == expected, $sformatf(
            "channel %0d: switch at %0d, the specification puts it at %0d", ch, seen, expected));
      if (seen == expected && seen != 0) commits++;
      compare_channel(ch, 256 * ((now >> 8) - 3));
      check_invariants(ch);
    end
    note($sformatf("%0d of %0d switches at the specified sample", commits, ROUNDS * PER_ROUND));
    finish_test();
  end
endmodule
