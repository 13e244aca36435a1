// One channel alone with a backlog of complete blocks: the loop engine's dump input is held until
// the engine's dump FIFO fills and the engine stalls, so the channel is picked for several passes
// back to back
module tb_top_e2e_single;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam int CH = 8;

  // The loop engine never waits for the memory, so only a hold at its own input backs dumps up
  // into the engine. Both sides of the handshake are forced, so no dump is taken or lost.
  task automatic hold_loop_input(bit hold);
    @(negedge clk);
    if (hold) begin
      force dut.u_gnss.u_loop.i_dump_valid = '0;
      force dut.u_gnss.u_loop.o_dump_ready = '0;
    end else begin
      release dut.u_gnss.u_loop.i_dump_valid;
      release dut.u_gnss.u_loop.o_dump_ready;
    end
  endtask

  initial begin
    longint unsigned now;
    longint unsigned w_end[NP];
    bit [31:0] value;
    int backlog;
    int max_backlog;
    grd_cmd_words_t words;

    watchdog_cycles = 500_000;
    #1;
    e2e_init(0);

    // Short code and a fast code rate: a dump every 522 samples
    cfgs[CH] = default_cfg(0, 0, 256);
    cfgs[CH].shift = 2;
    write_shadow(CH, cfgs[CH]);
    cmds.shadow[CH] = to_shadow(cfgs[CH]);
    anchor_ports();
    sat_rho[0] = 0.49;
    sats[0].chip_rate = 0.49 * GRD_FS_NOMINAL * (1.0 + PPM * 1.0e-6);
    words = start_words(CH, ((anchor_w[0] + 3) & ~64'd3) + 300, 0.0);
    send(words, "START of the only channel");
    cmds.running[CH] = 1;
    wait_samples(0, 1500);
    ring_consume();

    // Dumps wait at the loop engine until the channel falls two blocks behind
    hold_loop_input(1);
    max_backlog = 0;
    do begin
      wait_samples(0, 32);
      read_tb_now(now);
      rd(ch_reg(CH, REG_CH_BLOCK), value);
      backlog = int'((now >> 8) - 64'(value));
      if (backlog > max_backlog) max_backlog = backlog;
    end while (backlog < 2 && smp_edges[0] < anchor_edge[0] + 40000);
    hold_loop_input(0);
    note($sformatf("backlog of %0d blocks behind the write index", max_backlog));
    check(max_backlog >= 2, "the channel never had two complete blocks waiting: the case was not exercised");

    wait_samples(0, 3000);
    rd(ch_reg(CH, REG_CH_STATE), value);
    check(value[0] == 1 && value[10] == 0, $sformatf("CH_STATE 0x%h after the backlog", value));
    read_tb_now(now);
    repeat (3000) @(posedge clk);
    ring_consume();
    run_models(w_end);
    compare_channel(CH, 256 * ((now >> 8) - 3));
    check_invariants(CH);
    for (int ch = 0; ch < NC; ch++) if (ch != CH) check(got[ch].size() == 0, $sformatf("records for idle channel %0d", ch));
    note($sformatf("%0d dump records checked, the model has %0d dumps", ring_records, runners[CH].dumps.size()));
    finish_test();
  end
endmodule
