// Command ring reader alone: ring order, IDLE against the bus and the checks, stops and CLEAR
module tb_cmd_reader;
  import grd_pkg::*;

  localparam int SIZE_LOG2 = 12;
  localparam int RING_BYTES = 1 << SIZE_LOG2;
  localparam int CMD_BYTES = CMD_BEATS * AXI_DATA_W / 8;
  localparam int RING_CMDS = RING_BYTES / CMD_BYTES;
  localparam logic [AXI_ADDR_W-1:0] BASE = 32'h0004_3000;
  localparam int SETTLE_LIMIT = 400;

  `include "gen/grd_rng.svh"

  // Clock, reset and watchdog
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 400_000) begin
      $display("TEST FAILED: cycle watchdog at %0d core cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  int unsigned errors = 0;

  function automatic void check(bit ok, string msg);
    if (!ok) begin
      errors++;
      $display("[cycle %0d] ERROR: %s", cycle, msg);
      if (errors >= 20) $fatal(1, "too many errors");
    end
  endfunction

  grd_rng rng;

  // Ring settings as the register block drives them
  ring_cfg_t cfg;
  logic      clear = 1'b0;

  // Read channels
  logic                  ar_valid;
  logic                  ar_ready;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic                  r_valid = 1'b0;
  logic                  r_ready;
  logic [AXI_DATA_W-1:0] r_data = '0;
  logic [           1:0] r_resp = AXI_RESP_OKAY;
  logic                  r_last = 1'b0;

  // Checks
  logic                  cmd_valid;
  logic                  cmd_ready;
  cmd_t                  cmd;
  cmd_rsp_t              cmd_rsp;
  ring_status_t          status;
  logic [           1:0] resp;
  logic                  evt_stop;
  logic                  idle;

  grd_cmd_reader dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_clear    (clear),
      .o_ar_valid (ar_valid),
      .i_ar_ready (ar_ready),
      .o_ar_addr  (ar_addr),
      .i_r_valid  (r_valid),
      .o_r_ready  (r_ready),
      .i_r_data   (r_data),
      .i_r_resp   (r_resp),
      .i_r_last   (r_last),
      .o_cmd_valid(cmd_valid),
      .i_cmd_ready(cmd_ready),
      .o_cmd      (cmd),
      .i_cmd_rsp  (cmd_rsp),
      .o_status   (status),
      .o_resp     (resp),
      .o_evt_stop (evt_stop),
      .o_idle     (idle)
  );

  // Ring memory: slot s holds a command whose target names the slot and the
  // lap it was written in
  logic [63:0] slot_target[RING_CMDS];

  function automatic logic [AXI_DATA_W-1:0] beat_of(int slot, int beat);
    logic [AXI_DATA_W-1:0] data;
    data = {rng.next64(), rng.next64()};
    if (beat == 0) begin
      data[3:0]    = 4'(OP_RATE);
      data[14:8]   = 7'(slot);
      data[127:64] = slot_target[slot];
    end
    return data;
  endfunction

  // Read slave: addresses taken at random, bursts answered in order with
  // random gaps, and an error response on a chosen burst
  int                    ar_ready_pct = 70;
  int                    r_valid_pct = 60;
  int                    error_burst = -1;
  int                    bursts_taken = 0;
  logic [AXI_ADDR_W-1:0] burst_addr[$];
  bit                    burst_error[$];
  int                    beat = 0;
  logic                  rng_ready = 1'b0;

  assign ar_ready = rng_ready;

  always @(posedge clk) begin
    rng_ready <= rng.range(0, 99) < ar_ready_pct;

    // The beat on the bus is taken, since RREADY is always high
    if (r_valid) begin
      if (r_last) begin
        void'(burst_addr.pop_front());
        void'(burst_error.pop_front());
        beat = 0;
      end else begin
        beat++;
      end
    end
    if (ar_valid && ar_ready) begin
      burst_addr.push_back(ar_addr);
      burst_error.push_back(bursts_taken == error_burst);
      bursts_taken++;
    end

    r_valid <= 1'b0;
    r_last  <= 1'b0;
    if (burst_addr.size() != 0 && rng.range(0, 99) < r_valid_pct) begin
      int slot;
      slot = int'((burst_addr[0] - BASE) / CMD_BYTES);
      r_valid <= 1'b1;
      r_last  <= beat == CMD_BEATS - 1;
      r_data  <= beat_of(slot, beat);
      r_resp  <= burst_error[0] && beat == 1 ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  // Checks: commands taken at random, verdicts after a random delay, in order
  int              cmd_ready_pct = 50;
  longint unsigned verdict_due[$];
  logic            rsp_valid = 1'b0;
  logic            rng_cmd_ready = 1'b0;

  assign cmd_ready = rng_cmd_ready;
  assign cmd_rsp = '{valid: rsp_valid, reject: REJ_NONE};

  always @(posedge clk) begin
    rng_cmd_ready <= rng.range(0, 99) < cmd_ready_pct;
    rsp_valid <= 1'b0;
    if (cmd_valid && cmd_ready) verdict_due.push_back(cycle + 64'(rng.range(1, 12)));
    if (verdict_due.size() != 0 && verdict_due[0] <= cycle) begin
      rsp_valid <= 1'b1;
      void'(verdict_due.pop_front());
    end
  end

  // IDLE against what the ports show: no address waiting or burst open on
  // the bus, no command offered or awaiting its verdict, and while the ring
  // runs RPTR on WPTR. After IDLE with the ring stopped nothing may move.
  int  bursts_open = 0;
  int  owed = 0;
  int  idle_cycles = 0;
  int  quiet_checked = 0;
  logic [23:0] rptr_at_idle;
  logic [23:0] wptr_aligned;

  assign wptr_aligned = cfg.rptr & 24'(RING_BYTES - 1) & ~24'(CMD_BYTES - 1);

  always @(posedge clk) begin
    if (rst_n) begin
      logic running;
      logic expect_idle;
      running = cfg.enable && !status.error;
      expect_idle = !ar_valid && bursts_open == 0 && !cmd_valid && owed == 0
          && (!running || status.wptr == wptr_aligned);
      check(idle == expect_idle, $sformatf(
            "IDLE %0d, expected %0d (address %0d, bursts %0d, command %0d, owed %0d, running %0d, RPTR %h, WPTR %h)",
            idle, expect_idle, ar_valid, bursts_open, cmd_valid, owed, running, status.wptr,
            wptr_aligned));
      if (idle && !cfg.enable) begin
        if (idle_cycles != 0) begin
          check(!ar_valid && !r_valid && !cmd_valid && status.wptr == rptr_at_idle,
                "reader moved after IDLE with the ring disabled");
          quiet_checked++;
        end
        idle_cycles++;
        rptr_at_idle = status.wptr;
      end else begin
        idle_cycles = 0;
      end
      bursts_open <= bursts_open + int'(ar_valid && ar_ready) - int'(r_valid && r_last);
      owed <= owed + int'(cmd_valid && cmd_ready) - int'(rsp_valid);
    end
  end

  // Commands must arrive in ring order, each once
  int next_slot = 0;
  int delivered = 0;

  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      check(cmd.op == OP_RATE && int'(cmd.ch) == next_slot % 128 && cmd.target == slot_target[next_slot],
            $sformatf("command from slot %0d (target %h), expected slot %0d (target %h)", cmd.ch,
                      cmd.target, next_slot, slot_target[next_slot]));
      next_slot = (next_slot + 1) % RING_CMDS;
      delivered++;
    end
  end

  task automatic wait_idle(string what);
    int waited;
    waited = 0;
    repeat (2) @(posedge clk);
    while (!idle && waited < SETTLE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(idle, $sformatf("%s: IDLE not reached in %0d cycles", what, SETTLE_LIMIT));
    repeat (2) @(posedge clk);
  endtask

  // Software: write commands at the free slots and advance WPTR
  int written = 0;
  int sw_slot = 0;

  task automatic write_commands(int count);
    for (int k = 0; k < count; k++) begin
      slot_target[sw_slot] = {32'(written), 32'(sw_slot)};
      written++;
      sw_slot = (sw_slot + 1) % RING_CMDS;
      @(posedge clk);
      cfg.rptr <= 24'(sw_slot * CMD_BYTES);
      repeat (rng.range(0, 6)) @(posedge clk);
    end
  endtask

  initial begin
    int value;
    if (!$value$plusargs("seed=%d", value)) value = 1;
    rng = new(64'(value) ^ 64'h7777);
    cfg = '0;
    cfg.base = BASE;
    cfg.size_log2 = 5'(SIZE_LOG2);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Idle from reset, with the ring disabled and enabled
    check(idle, "IDLE clear after reset");
    cfg.enable <= 1'b1;
    repeat (4) @(posedge clk);
    check(idle, "IDLE clear on an enabled empty ring");

    // Laps of the ring in bursts of commands, waiting for IDLE in between
    for (int round = 0; round < 12; round++) begin
      write_commands(rng.range(1, 20));
      wait_idle($sformatf("round %0d", round));
      check(delivered == written && status.wptr == wptr_aligned, $sformatf(
            "round %0d: %0d of %0d commands checked at IDLE", round, delivered, written));
    end

    // ENABLE cleared with bursts in flight, then resumed
    for (int round = 0; round < 8; round++) begin
      fork
        write_commands(rng.range(8, 30));
        begin
          repeat (rng.range(5, 60)) @(posedge clk);
          cfg.enable <= 1'b0;
        end
      join
      wait_idle($sformatf("stop %0d", round));
      repeat (rng.range(20, 60)) @(posedge clk);
      cfg.enable <= 1'b1;
      wait_idle($sformatf("resume %0d", round));
      check(delivered == written, $sformatf("resume %0d: %0d of %0d commands checked", round,
                                            delivered, written));
    end

    // An error response stops the ring; IDLE once the rest is collected
    error_burst = bursts_taken + 2;
    write_commands(12);
    wait_idle("error stop");
    check(status.error, "error response did not stop the ring");
    cfg.enable <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    cfg.enable <= 1'b1;
    error_burst = -1;
    wait_idle("after the error");
    check(delivered == written, $sformatf("after the error: %0d of %0d commands checked",
                                          delivered, written));

    // CLEAR with verdicts owed: IDLE waits for them
    cmd_ready_pct = 100;
    write_commands(10);
    cfg.enable <= 1'b0;
    @(posedge clk);
    clear <= 1'b1;
    cfg.rptr <= '0;
    sw_slot = 0;
    @(posedge clk);
    clear <= 1'b0;
    wait_idle("CLEAR");
    next_slot = 0;
    delivered = written;
    cfg.enable <= 1'b1;
    write_commands(5);
    wait_idle("after CLEAR");
    check(delivered == written, "commands after CLEAR not checked");

    $display("%0d commands written, %0d quiet cycles checked after IDLE", written, quiet_checked);
    check(quiet_checked > 100, "too few stopped-and-idle cycles checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
