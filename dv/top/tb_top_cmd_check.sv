// Command checks on the register path: every reason, queue limits and stopped channels
module tb_top_cmd_check;
  `include "grd_top_harness.svh"

  grd_cmd_model    cmds;
  grd_tb_cfg_t     cfgs[NC];
  longint unsigned now[NP];
  bit              up[NP];

  localparam bit [47:0] CODE_RATE = 48'h4000_0000_0000;  // a quarter chip per sample

  task automatic refresh_now();
    longint unsigned w[NP];
    bit [31:0] value;
    rd(REG_TB_CTRL, value);
    read_write_indexes(value, w);
    for (int p = 0; p < NP; p++) begin
      rd(port_reg(p, REG_PORT_STATUS), value);
      up[p] = value[0];
      now[p] = w[p];
    end
  endtask

  task automatic set_cfg(int ch, grd_tb_cfg_t c);
    cfgs[ch] = c;
    write_shadow(ch, c);
    cmds.shadow[ch] = to_shadow(c);
  endtask

  // Issue, compare the verdict with the model and the register-path answer
  task automatic issue(grd_cmd_words_t words, string what);
    longint unsigned w[];
    bit port_up[];
    cmd_reject_e expected;
    bit [1:0] resp;
    bit [31:0] last;
    w = new[NP];
    port_up = new[NP];
    foreach (w[p]) begin
      w[p] = now[p];
      port_up[p] = up[p];
    end
    expected = cmds.check(words, w, port_up);
    issue_cmd(words, resp);
    cmds.apply(words, expected);
    check(resp == ((expected == REJ_NONE) ? AXI_RESP_OKAY : AXI_RESP_SLVERR),
          $sformatf("%s: CMD_ISSUE answered %0d, expected reason %s", what, resp, expected.name()));
    rd(REG_CMD_LAST, last);
    check(last[2:0] == expected && last[14:8] == words[0][14:8],
          $sformatf("%s: CMD_LAST 0x%h, expected reason %0d", what, last, expected));
  endtask

  task automatic check_counts(string what);
    for (int r = 1; r <= 6; r++)
      rd_expect(REG_REJ_COUNT + 16'(4 * (r - 1)), cmds.rej_count[r], $sformatf("%s: REJ_COUNT%0d", what, r));
    rd_expect(REG_ACCEPT_COUNT, cmds.accept_count, {what, ": ACCEPT_COUNT"});
  endtask

  task automatic wait_port_index(int p, longint unsigned index);
    do begin
      wait_samples(p, 64);
      refresh_now();
    end while (now[p] <= index);
  endtask

  function automatic grd_cmd_words_t start_cmd(int ch, longint unsigned target);
    return make_cmd(OP_START, ch, target, 48'h0001_0000_0000, CODE_RATE, 0, 48'h1234_5678_9ABC,
                    {16'd17, 48'h8000_0000_0000}, 0);
  endfunction

  function automatic grd_cmd_words_t rate_cmd(int ch, longint unsigned target, bit [3:0] flags = 0,
                                              bit [63:0] code_step = 0);
    return make_cmd(OP_RATE, ch, target, 48'h0000_8000_0000, CODE_RATE + 48'h100, 0, 0, code_step, 0,
                    flags);
  endfunction

  function automatic grd_cmd_words_t stop_cmd(int ch);
    return make_cmd(OP_STOP, ch, 0, 0, 0, 0, 0, 0, 0);
  endfunction

  initial begin
    grd_tb_cfg_t c;
    grd_cmd_words_t words;
    bit [31:0] value;
    longint unsigned t1;
    bit [1:0] resp;

    watchdog_cycles = 300_000;
    cmds = new(NC);
    #1;
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    wr(REG_IRQ_ENABLE, 32'(1) << IRQ_CMD_REJECT);
    for (int ch = 0; ch < NC; ch++) set_cfg(ch, default_cfg(ch % 2, 0, 1023));
    refresh_now();

    // Malformed: opcode, channel, code rate, code step, and each invalid shadow field
    words = start_cmd(0, now[0] + 4000);
    words[0][3:0] = 0;
    issue(words, "opcode 0");
    words[0][3:0] = 4'd9;
    issue(words, "opcode 9");
    issue(start_cmd(NC, now[0] + 4000), "channel 24");
    issue(start_cmd(127, now[0] + 4000), "channel 127");
    words = start_cmd(2, now[0] + 4000);
    {words[7], words[6]} = 64'h8000_0000_0000;
    issue(words, "code rate 2^47");
    words = start_cmd(2, now[0] + 4000);
    {words[13], words[12]} = {16'd1023, 48'h0};
    issue(words, "code phase at LEN chips");
    c = default_cfg(0, 0, 255);
    set_cfg(3, c);
    issue(start_cmd(3, now[0] + 4000), "LEN 255");
    c.len = 16385;
    set_cfg(3, c);
    issue(start_cmd(3, now[0] + 4000), "LEN 16385");
    c = default_cfg(0, 0, 1023);
    c.int_epochs = 0;
    set_cfg(3, c);
    issue(start_cmd(3, now[0] + 4000), "INT_EPOCHS 0");
    c = default_cfg(0, 0, 1023);
    c.boc_ratio = 1;
    set_cfg(3, c);
    issue(start_cmd(3, now[0] + 4000), "BOC_RATIO times LEN odd");
    c = default_cfg(0, 0, 1023);
    c.ovl_en = 1;
    set_cfg(3, c);
    issue(start_cmd(3, now[0] + 4000), "OVL_EN with OVL_LEN 0");
    c.ovl_en = 0;
    c.ovl_len = 16385;
    set_cfg(3, c);
    issue(start_cmd(3, now[0] + 4000), "OVL_LEN 16385");
    c.ovl_en = 1;
    c.ovl_len = 25;
    c.align_en = 1;
    c.align_res = 25;
    set_cfg(3, c);
    issue(start_cmd(3, now[0] + 4000), "ALIGN_RES not below OVL_LEN");
    c.align_res = 24;
    set_cfg(3, c);
    c = default_cfg(0, 0, 1023);
    c.track = 3;
    set_cfg(3, c);
    issue(start_cmd(3, now[0] + 4000), "TRACK 3");
    c = default_cfg(0, 0, 1023);
    c.ctrl = 3;
    set_cfg(3, c);
    issue(start_cmd(3, now[0] + 4000), "CTRL 3");
    set_cfg(3, default_cfg(0, 0, 1023));
    check_counts("malformed");

    // Misaligned, late and stopped
    issue(start_cmd(4, now[0] + 4002), "misaligned START");
    issue(start_cmd(4, now[0] - 400), "late START");
    issue(rate_cmd(5, now[1] + 4000), "RATE to a stopped channel");
    issue(stop_cmd(5), "STOP to a stopped channel");
    issue(start_cmd(5, now[1] + 500), "START after rejections");
    check_counts("misaligned, late, stopped");
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_CMD_REJECT], "IRQ_CMD_REJECT not set");
    check(irq == 1'b1, "o_irq low with CMD_REJECT set and enabled");
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_REJECT);

    // Channels 0 and 1 running, then order and full queue on channel 0
    t1 = (now[0] + 800) & ~64'd3;
    issue(start_cmd(0, t1), "START channel 0");
    issue(start_cmd(1, t1 + 4), "START channel 1");
    wait_port_index(0, t1 + 300);
    cmds.running[0] = 1;
    cmds.running[1] = 1;
    cmds.applied(0, t1);
    cmds.applied(1, t1 + 4);
    cmds.running[5] = 1;
    cmds.applied(5, cmds.queue[5][0]);
    rd(ch_reg(0, REG_CH_STATE), value);
    check(value[0] == 1 && value[9:8] == 0, $sformatf("channel 0 CH_STATE 0x%h after its START", value));
    refresh_now();
    t1 = (now[0] + 20000) & ~64'hFF;
    issue(rate_cmd(0, t1 + 16), "RATE 1");
    issue(rate_cmd(0, t1 + 200), "RATE in the same block");
    issue(rate_cmd(0, t1 - 256), "RATE in an earlier block");
    issue(rate_cmd(0, t1 + 256), "RATE 2");
    issue(rate_cmd(0, t1 + 1024), "RATE into a full queue");
    issue(rate_cmd(0, t1 + 1036, 4'b0010, 64'h0002_0000_0000_0001), "code step above two chips");
    issue(rate_cmd(0, t1 + 1040, 4'b0010, 64'hFFFE_0000_0000_0000), "code step of minus two chips");
    rd(ch_reg(0, REG_CH_STATE), value);
    check(value[9:8] == 2, $sformatf("channel 0 shows %0d queued commands, expected 2", value[9:8]));
    check_counts("order and full");

    // Out-of-order channels on the register path (a later target for one channel first)
    refresh_now();
    t1 = (now[0] + 1500) & ~64'd3;
    issue(start_cmd(6, t1), "START channel 6 at T1");
    issue(rate_cmd(1, t1 + 163680), "RATE channel 1 at T1 + 5 ms");
    issue(start_cmd(8, t1), "START channel 8 at T1");
    wait_port_index(0, t1 + 300);
    rd(ch_reg(6, REG_CH_STATE), value);
    check(value[0] == 1, "channel 6 not running after its START target");
    rd(ch_reg(8, REG_CH_STATE), value);
    check(value[0] == 1, "channel 8 not running after its START target");
    cmds.running[6] = 1;
    cmds.running[8] = 1;
    cmds.applied(6, t1);
    cmds.applied(8, t1);

    // STOP flushes the queue; afterwards only START is taken
    issue(stop_cmd(0), "STOP channel 0 with two queued");
    cmds.running[0] = 0;
    issue(rate_cmd(0, now[0] + 30000), "RATE after STOP");
    wait_samples(0, 600);
    rd(ch_reg(0, REG_CH_STATE), value);
    check(value[0] == 0 && value[3:1] == STOP_HOST && value[9:8] == 0,
          $sformatf("channel 0 CH_STATE 0x%h after STOP", value));
    refresh_now();
    issue(start_cmd(0, (now[0] + 2000) & ~64'd3), "START after STOP");
    check_counts("after STOP");

    // A port that is down makes every START on it late
    smp_run[1] = 0;
    repeat (PORT_WATCHDOG_CYCLES + 300) @(posedge clk);
    refresh_now();
    check(!up[1], "port 1 still up with its clock stopped");
    issue(start_cmd(9, now[0] + 8000), "START on a down port");
    rd(ch_reg(1, REG_CH_STATE), value);
    check(value[0] == 0 && value[3:1] == STOP_PORT, $sformatf("channel 1 CH_STATE 0x%h after its port went down", value));
    cmds.running[1] = 0;
    issue(rate_cmd(1, now[0] + 8000), "RATE to a channel stopped by its port");
    smp_run[1] = 1;
    wait_samples(1, 200);
    refresh_now();
    check_counts("port down");

    // Commits at one tic: reserved TRACK or CTRL stops the channel with CONFIG, a valid
    // shadow keeps it running
    refresh_now();
    issue(start_cmd(10, (now[0] + 800) & ~64'd3), "START channel 10");
    c = default_cfg(0, 0, 1023);
    c.track = 3;
    set_cfg(6, c);
    c = default_cfg(0, 0, 1023);
    c.ctrl = 3;
    set_cfg(8, c);
    c = default_cfg(0, 0, 1023);
    c.track = TRACK_DE;
    set_cfg(10, c);
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_CFG_ERROR);
    wr(REG_COMMIT_ARM, (32'(1) << 6) | (32'(1) << 8) | (32'(1) << 10));
    t1 = (now[0] + 3000) & ~64'd3;
    wr(REG_TIC_NEXT_LO, t1[31:0]);
    wr(REG_TIC_NEXT_HI, t1[63:32]);
    wr(REG_TB_CTRL, 32'h10);
    // A quarter chip per sample on 1,023 chips closes an integration every 4,092 samples
    wait_port_index(0, t1 + 5000);
    wr(REG_TB_CTRL, 32'h0);
    rd(ch_reg(6, REG_CH_STATE), value);
    check(value[0] == 0 && value[3:1] == STOP_CONFIG,
          $sformatf("channel 6 CH_STATE 0x%h after a commit with TRACK 3", value));
    rd(ch_reg(8, REG_CH_STATE), value);
    check(value[0] == 0 && value[3:1] == STOP_CONFIG,
          $sformatf("channel 8 CH_STATE 0x%h after a commit with CTRL 3", value));
    rd(ch_reg(0, REG_CH_STATE), value);
    check(value[0] == 1 && value[7:6] == 2,
          $sformatf("channel 0 CH_STATE 0x%h, its START after STOP is long past", value));
    rd(ch_reg(10, REG_CH_STATE), value);
    check(value[0] == 1 && value[7:6] == 2,
          $sformatf("channel 10 CH_STATE 0x%h after its START and a valid commit", value));
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_CFG_ERROR], "IRQ_CFG_ERROR not set by the invalid commits");
    cmds.running[6] = 0;
    cmds.running[8] = 0;
    cmds.running[10] = 1;
    cmds.applied(10, cmds.queue[10][0]);
    issue(rate_cmd(6, now[0] + 8000), "RATE to a channel stopped by its commit");
    check_counts("invalid commits");

    // The bus is still answering
    axil_write(REG_SCRATCH, 32'h5A5A_0001, resp);
    check(resp == AXI_RESP_OKAY, "SCRATCH write after the rejections");
    rd_expect(REG_SCRATCH, 32'h5A5A_0001, "SCRATCH");
    finish_test();
  end
endmodule
