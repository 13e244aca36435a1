// Core reset with command bursts in flight, and ring access in the first cycle after it
module tb_top_cmd_ring_reset;
  `include "grd_top_harness.svh"
  `include "host/grd_host_rings.svh"
  `include "host/grd_host_checks.svh"

  localparam bit [31:0] CMD_BASE = 32'h4002_0000;
  localparam bit [31:0] CMD_BASE_AFTER = 32'h4005_1000;

  function automatic grd_cmd_words_t mixed_cmd(int kind);
    int ch;
    ch = test_rng.range(0, NC - 1);
    case (kind)
      0: return make_cmd(OP_STOP, ch, 0, 0, 0, 0, 0, 0, 0);
      1: return make_cmd(OP_RATE, ch, al(now[0] + 9000), 0, 48'h100, 0, 0, 0, 0);
      2: return make_cmd(OP_NONE, ch, al(now[0] + 9000), 0, 48'h100, 0, 0, 0, 0);
      3: return make_cmd(OP_START, ch, al(now[ch % 2] + 9000) + 2, 0, 48'h100, 0, 0, 0, 0);
      default: return make_cmd(OP_START, ch, al(now[ch % 2] - 2000), 0, 48'h100, 0, 0, 0, 0);
    endcase
  endfunction

  // Commands put without verdicts: a reset will abandon them
  task automatic put_unchecked(int count);
    refresh_now();
    for (int k = 0; k < count; k++) cring_put(mixed_cmd(test_rng.range(0, 4)));
  endtask

  task automatic put_mixed(int count);
    refresh_now();
    for (int k = 0; k < count; k++) begin
      grd_cmd_words_t words;
      words = mixed_cmd(test_rng.range(0, 4));
      account(words, predict(words), 1);
      cring_put(words);
    end
  endtask

  // Wait until a read burst is partly delivered, with others behind it
  task automatic wait_mid_burst(string what);
    longint unsigned limit;
    limit = cycle + 100_000;
    while (!(mem_r_beat > 0 && mem_ar_q.size() >= 2)) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf("testbench: no partly delivered burst for %s", what));
        return;
      end
    end
  endtask

  // Core reset, released with a read of RPTR and a write of RING_BASE of the command ring
  // presented in the first cycle
  task automatic reset_with_ring_access(bit [31:0] new_base);
    longint unsigned release_cycle;
    longint unsigned ar_cycle;
    longint unsigned aw_cycle;
    longint unsigned w_cycle;
    bit ar_done;
    bit aw_done;
    bit w_done;
    bit r_done;
    bit b_done;
    host_lock();
    rst_n <= 1'b0;
    repeat (30) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
    s_araddr <= ring_reg(RING_CMD, REG_RING_RPTR);
    s_arvalid <= 1'b1;
    s_awaddr <= ring_reg(RING_CMD, REG_RING_BASE);
    s_awvalid <= 1'b1;
    s_wdata <= new_base;
    s_wstrb <= 4'hF;
    s_wvalid <= 1'b1;
    s_rready <= 1'b1;
    s_bready <= 1'b1;
    ar_done = 0;
    aw_done = 0;
    w_done = 0;
    r_done = 0;
    b_done = 0;
    while (!(ar_done && aw_done && w_done && r_done && b_done)) begin
      @(posedge clk);
      if (!ar_done && s_arready) begin
        ar_done = 1;
        ar_cycle = cycle;
        s_arvalid <= 1'b0;
      end
      if (!aw_done && s_awready) begin
        aw_done = 1;
        aw_cycle = cycle;
        s_awvalid <= 1'b0;
      end
      if (!w_done && s_wready) begin
        w_done = 1;
        w_cycle = cycle;
        s_wvalid <= 1'b0;
      end
      if (!r_done && s_rvalid) begin
        r_done = 1;
        check(s_rdata == 0 && s_rresp == AXI_RESP_OKAY,
              $sformatf("first-cycle read of the command ring RPTR gave 0x%h resp %0d", s_rdata, s_rresp));
        s_rready <= 1'b0;
      end
      if (!b_done && s_bvalid) begin
        b_done = 1;
        check(s_bresp == AXI_RESP_OKAY, "first-cycle write of RING_BASE answered an error");
        s_bready <= 1'b0;
      end
    end
    check(ar_cycle == release_cycle + 1 && aw_cycle == release_cycle + 1 && w_cycle == release_cycle + 1,
          $sformatf("first-cycle transfers taken %0d (AR), %0d (AW), %0d (W) cycles after the release",
                    ar_cycle - release_cycle, aw_cycle - release_cycle, w_cycle - release_cycle));
    host_unlock();
  endtask

  task automatic check_reset_values(bit [31:0] base, string what);
    rd_expect(ring_reg(RING_CMD, REG_RING_CTRL), 0, {what, ": RING_CTRL"});
    rd_expect(ring_reg(RING_CMD, REG_RING_BASE), base, {what, ": RING_BASE"});
    rd_expect(ring_reg(RING_CMD, REG_RING_WPTR), 0, {what, ": WPTR"});
    rd_expect(ring_reg(RING_CMD, REG_RING_RPTR), 0, {what, ": RPTR"});
    rd_expect(ring_reg(RING_CMD, REG_RING_STATUS), 32'h10, {what, ": RING_STATUS (IDLE)"});
    rd_expect(REG_IRQ_STATUS, 0, {what, ": IRQ_STATUS"});
    rd_expect(REG_IRQ_ENABLE, 0, {what, ": IRQ_ENABLE"});
    check_counts(what);
  endtask

  // The reset clears the shadows too, so every START is malformed until they are written
  function automatic void models_after_reset();
    cmds = new(NC);
    ring_rejects = 0;
    ring_commands = 0;
    cmd_last = 0;
  endfunction

  initial begin
    grd_tb_cfg_t c;
    int ar_before;
    bit code[];

    watchdog_cycles = 800_000;
    cmds = new(NC);
    #1;
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    code = new[1023];
    foreach (code[k]) code[k] = test_rng.chance(50);
    load_code(0, code, null);
    for (int ch = 0; ch < NC; ch++) begin
      c = default_cfg(ch % 2, 0, 1023);
      write_shadow(ch, c);
      cmds.shadow[ch] = to_shadow(c);
    end
    wr(REG_IRQ_ENABLE, (32'(1) << IRQ_CMD_REJECT) | (32'(1) << IRQ_AXI_ERROR));
    cring_setup(CMD_BASE, 12);
    wait_samples(0, 3000);

    // Some commands checked, then a reset with bursts in flight and one partly delivered
    put_mixed(12);
    cring_kick();
    cring_wait(cring_wptr, 20_000, "before the reset");
    check_counts("before the reset");
    mem_r_lat_min = 300;
    mem_r_lat_max = 600;
    mem_r_ready_pct = 40;
    put_unchecked(30);
    cring_kick();
    wait_mid_burst("the first reset");
    note($sformatf("core reset with %0d read bursts in flight, beat %0d of the first delivered",
                   mem_ar_q.size(), mem_r_beat));
    reset_with_ring_access(CMD_BASE_AFTER);
    ar_before = mem_ar_log.size();
    models_after_reset();
    cring_base = CMD_BASE_AFTER;
    cring_wptr = 0;

    // The ring is stopped and back at its reset values; nothing is fetched
    check_reset_values(CMD_BASE_AFTER, "after the core reset in mid-fetch");
    repeat (5000) @(posedge clk);
    check(mem_ar_log.size() == ar_before, "read bursts after the core reset with the ring disabled");

    // The ring works from its new base, from offset 0, ports coming up meanwhile
    mem_r_lat_min = 2;
    mem_r_lat_max = 16;
    mem_r_ready_pct = 70;
    wr(REG_IRQ_ENABLE, (32'(1) << IRQ_CMD_REJECT) | (32'(1) << IRQ_AXI_ERROR));
    wr(ring_reg(RING_CMD, REG_RING_CTRL), 32'd12 << 8 | 32'h1);
    for (int p = 0; p < NP; p++) wait_port_up(p);
    // Shadows of even channels written again; odd ones keep their reset values
    for (int ch = 0; ch < NC; ch += 2) begin
      c = default_cfg(ch % 2, 0, 1023);
      write_shadow(ch, c);
      cmds.shadow[ch] = to_shadow(c);
    end
    wait_samples(0, 2500);
    put_mixed(60);
    cring_kick();
    cring_wait(cring_wptr, 40_000, "after the reset");
    check(mem_ar_log.size() == ar_before + 60 && mem_ar_log[ar_before].addr == CMD_BASE_AFTER,
          "fetch after the reset does not start at the new base");
    check_counts("after the reset");

    // Second reset: ring enabled with commands pending and bursts in flight. After it the
    // commands still sit in memory, and nothing is fetched.
    mem_r_lat_min = 200;
    mem_r_lat_max = 400;
    mem_r_ready_pct = 30;
    put_unchecked(20);
    cring_kick();
    wait_mid_burst("the second reset");
    core_reset(25);
    @(posedge clk);
    ar_before = mem_ar_log.size();
    models_after_reset();
    check_reset_values(0, "after the second core reset");
    repeat (5000) @(posedge clk);
    check(mem_ar_log.size() == ar_before, "read bursts after the second core reset");
    finish_test();
  end
endmodule
