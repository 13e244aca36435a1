// Command verdicts from the model and the counters that report them

grd_cmd_model    cmds;
longint unsigned now[NP];
bit              up[NP];
int unsigned     ring_rejects = 0;
int unsigned     ring_commands = 0;
bit [31:0]       cmd_last = 0;

task automatic refresh_now();
  longint unsigned w[NP];
  bit [31:0] value;
  read_write_indexes(32'h0, w);
  for (int p = 0; p < NP; p++) begin
    rd(port_reg(p, REG_PORT_STATUS), value);
    up[p] = value[0];
    now[p] = w[p];
  end
endtask

function automatic cmd_reject_e predict(grd_cmd_words_t words);
  longint unsigned w[];
  bit port_up[];
  w = new[NP];
  port_up = new[NP];
  foreach (w[p]) begin
    w[p] = now[p];
    port_up[p] = up[p];
  end
  return cmds.check(words, w, port_up);
endfunction

// Model bookkeeping of one verdict. A START queued counts as running for the STOPPED check.
function automatic void account(grd_cmd_words_t words, cmd_reject_e verdict, bit from_ring);
  cmds.apply(words, verdict);
  if (verdict == REJ_NONE && words[0][3:0] == OP_START) cmds.running[words[0][14:8]] = 1;
  if (from_ring) begin
    ring_commands++;
    if (verdict != REJ_NONE) ring_rejects++;
  end
endfunction

task automatic check_counts(string what);
  grd_cmd_counts_t counts;
  read_cmd_counts(counts);
  for (int r = 1; r <= 6; r++)
    check(counts.rej[r] == cmds.rej_count[r],
          $sformatf("%s: REJ_COUNT%0d %0d, expected %0d", what, r, counts.rej[r], cmds.rej_count[r]));
  check(counts.accepted == cmds.accept_count,
        $sformatf("%s: ACCEPT_COUNT %0d, expected %0d", what, counts.accepted, cmds.accept_count));
  check(counts.ring_drops == ring_rejects,
        $sformatf("%s: RING_DROPS of the command ring %0d, expected %0d", what, counts.ring_drops, ring_rejects));
  rd_expect(REG_CMD_LAST, cmd_last, {what, ": CMD_LAST moved by a ring command"});
endtask

// One command through the ring, with its verdict checked on its own
task automatic ring_one(grd_cmd_words_t words, string what);
  cmd_reject_e expected;
  bit [31:0] status;
  expected = predict(words);
  account(words, expected, 1);
  wr(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_REJECT);
  cring_put(words);
  cring_kick();
  cring_wait(cring_wptr, 4000, what);
  check_counts(what);
  rd(REG_IRQ_STATUS, status);
  check(status[IRQ_CMD_REJECT] == (expected != REJ_NONE),
        $sformatf("%s: IRQ_CMD_REJECT %0d, expected reason %s", what, status[IRQ_CMD_REJECT], expected.name()));
  if (expected != REJ_NONE) check(irq === 1'b1, {what, ": o_irq low after a reject with the cause enabled"});
endtask

task automatic reg_issue(grd_cmd_words_t words, string what);
  cmd_reject_e expected;
  bit [1:0] resp;
  expected = predict(words);
  issue_cmd(words, resp);
  account(words, expected, 0);
  cmd_last = 32'(expected) | (32'(words[0][14:8]) << 8);
  check(resp == ((expected == REJ_NONE) ? AXI_RESP_OKAY : AXI_RESP_SLVERR),
        $sformatf("%s: CMD_ISSUE answered %0d, expected %s", what, resp, expected.name()));
endtask

