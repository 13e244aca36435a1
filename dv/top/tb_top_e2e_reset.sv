// Each clock domain reset alone while the channels track; dumps checked across every reset. The
// large build defines GRD_TOP_LARGE first and runs 32 channels, eight on each port.
module tb_top_e2e_reset;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

`ifdef GRD_TOP_LARGE
  localparam int ACTIVE = 32;
`else
  localparam int ACTIVE = NC;
`endif

  bit consuming = 1;

  task automatic start_all(bit only_port_valid, int only_port, longint unsigned base);
    for (int ch = 0; ch < ACTIVE; ch++)
      if (!only_port_valid || cfgs[ch].port == only_port) begin
        send(start_words(ch, base + 600 + 4 * (29 * ch % 61) + 48 * ch, 0.0), $sformatf("START channel %0d", ch));
        cmds.running[ch] = 1;
      end
  endtask

  task automatic check_phase(string what);
    longint unsigned now;
    longint unsigned w_end[NP];
    read_tb_now(now);
    repeat (3000) @(posedge clk);
    ring_consume();
    run_models(w_end);
    for (int ch = 0; ch < NC; ch++) begin
      compare_channel(ch, 256 * ((now >> 8) - 3));
      check_invariants(ch);
    end
    note($sformatf("%s: %0d records so far", what, ring_records));
  endtask

  // Sample-domain reset of port p while its channels and the other port's run
  task automatic port_reset_phase(int p);
    longint unsigned now;
    longint unsigned reset_edge;
    longint unsigned tics;
    longint unsigned tic_index;
    bit [31:0] value;
    string what;
    what = $sformatf("reset of port %0d", p);

    read_tb_now(now);
    tic_index = (now + 400) & ~64'd3;
    wr(REG_TIC_NEXT_LO, tic_index[31:0]);
    wr(REG_TIC_NEXT_HI, tic_index[63:32]);
    rd(REG_TIC_COUNT, value);
    tics = value;
    wr(REG_TB_CTRL, 32'h10);

    wait_samples(p, 100);
    read_tb_now(now);
    smp_rst_req[p] = 0;
    reset_edge = smp_edges[p];
    for (int ch = 0; ch < ACTIVE; ch++)
      if (cfgs[ch].port == p) begin
        runners[ch].stop_valid = 1;
        runners[ch].stop_block = now >> 8;
        run_settle[ch].push_back(256 * ((now >> 8) - 3));
        cmds.running[ch] = 0;
      end
    wait_samples(p, 700);

    // Stopped with PORT on the down port, running on the other; the tic went on
    for (int ch = 0; ch < ACTIVE; ch++) begin
      rd(ch_reg(ch, REG_CH_STATE), value);
      if (cfgs[ch].port == p)
        check(value[0] == 0 && value[3:1] == STOP_PORT, $sformatf("%s: channel %0d CH_STATE 0x%h", what, ch, value));
      else
        check(value[0] == 1, $sformatf("%s: channel %0d on the other port stopped (CH_STATE 0x%h)", what, ch, value));
    end
    rd_expect(REG_TIC_COUNT, tics + 1, {what, ": TIC_COUNT"});
    rd_expect(REG_TB_STATUS, {29'h0, 1'b1, 2'(p == 0 ? 1 : 0)}, {what, ": TB_STATUS"}, 32'h7);

    smp_rst_req[p] = 1;
    wait_samples(p, 200);
    reanchor_port(p, reset_edge);
    read_tb_now(now);
    start_all(1, p, (now + 3) & ~64'd3);
    wait_samples(0, 3000);
    check_phase(what);
  endtask

  initial begin
    longint unsigned base;
    longint unsigned w_end[NP];
    bit [31:0] value;

    watchdog_cycles = 700_000;
    #1;
    e2e_init(0);
    // Channels on every port of the large build; those away from their satellite's port track noise
    if (NP > 2)
      for (int ch = 0; ch < ACTIVE; ch++) begin
        cfgs[ch].port = ch % NP;
        write_shadow(ch, cfgs[ch]);
        cmds.shadow[ch] = to_shadow(cfgs[ch]);
      end
    anchor_ports();
    base = (anchor_w[0] + 3) & ~64'd3;
    start_all(0, 0, base);
    fork
      while (consuming) begin
        repeat (3000) @(posedge clk);
        if (consuming) ring_consume();
      end
    join_none
    wait_samples(0, 3500);
    check_phase("before the resets");

    for (int p = NP - 1; p >= 0; p--) port_reset_phase(p);

    // Core reset: every channel stops, registers reset, code RAM kept
    consuming = 0;
    check_phase("before the core reset");
    first_cycle_access(32'h0BAD_F00D);
    for (int ch = 0; ch < NC; ch++) rd_expect(ch_reg(ch, REG_CH_STATE), 0, "CH_STATE after core reset", 32'h1);
    rd_expect(ring_reg(RING_DUMP, REG_RING_CTRL), 0, "RING_CTRL after core reset");
    models_after_core_reset();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    setup_ring();
    for (int ch = 0; ch < NC; ch++) write_shadow(ch, cfgs[ch]);
    wait_samples(0, 100);
    anchor_ports();
    start_all(0, 0, (anchor_w[0] + 3) & ~64'd3);
    consuming = 1;
    fork
      while (consuming) begin
        repeat (3000) @(posedge clk);
        if (consuming) ring_consume();
      end
    join_none
    wait_samples(0, 4000);
    consuming = 0;
    check_phase("after the core reset");
    rd(ring_reg(RING_DUMP, REG_RING_STATUS), value);
    check(value[1:0] == 0, $sformatf("dump ring status 0x%h", value));
    finish_test();
  end
endmodule
