// Host steps, searches and record checks of the acquisition tests at the top

// The checks and cases are class methods because Verilator compiles each method as a function of
// its own, while it expands a module task into every caller. Each harness task is therefore
// called from one place below.
class grd_top_acq_checks;

  // Harness steps
  task rd(input bit [15:0] addr, output bit [31:0] data);
    tb_top_acq.rd(addr, data);
  endtask

  task wr(input bit [15:0] addr, input bit [31:0] data);
    tb_top_acq.wr(addr, data);
  endtask

  task axil_write(input bit [15:0] addr, input bit [31:0] data, output bit [1:0] resp);
    tb_top_acq.axil_write(addr, data, resp);
  endtask

  task read_tb_now(output longint unsigned now);
    tb_top_acq.read_tb_now(now);
  endtask

  task wait_samples(int p, int count);
    tb_top_acq.wait_samples(p, count);
  endtask

  task wait_port_up(int p);
    tb_top_acq.wait_port_up(p);
  endtask

  task load_code(int slot, bit code[], grd_code_image image);
    tb_top_acq.load_code(slot, code, image);
  endtask

  task feed_upto(int p, longint unsigned last);
    tb_top_acq.feed_upto(p, last);
  endtask

  task run_models(output longint unsigned w_end[NP]);
    tb_top_acq.run_models(w_end);
  endtask

  task reanchor_port(int p, longint unsigned reset_edge);
    tb_top_acq.reanchor_port(p, reset_edge);
  endtask

  task write_shadow(int ch, grd_tb_cfg_t c);
    tb_top_acq.write_shadow(ch, c);
  endtask

  task send(grd_cmd_words_t words, string what);
    tb_top_acq.send(words, what);
  endtask

  task write_profile(int k, bit [31:0] words[LOOP_PROFILE_WORDS]);
    tb_top_acq.write_profile(k, words);
  endtask

  task add_loop_sat(int s, loop_sat_t ls, real amp);
    tb_top_acq.add_loop_sat(s, ls, amp);
  endtask

  task setup_loop_channel(int ch, int s, grd_tb_cfg_t c, loop_design_t d);
    tb_top_acq.setup_loop_channel(ch, s, c, d);
  endtask

  task anchor_loop_ports();
    tb_top_acq.anchor_loop_ports();
  endtask

  task consume_loop();
    tb_top_acq.consume_loop();
  endtask

  task check_all_records();
    tb_top_acq.check_all_records();
  endtask

  task check_lock(int ch, int count, real max_carr, real max_code, string what);
    tb_top_acq.check_lock(ch, count, max_carr, max_code, what);
  endtask

  task first_cycle_access(bit [31:0] scratch);
    tb_top_acq.first_cycle_access(scratch);
  endtask

  task models_after_core_reset();
    tb_top_acq.models_after_core_reset();
  endtask

  task setup_ring();
    tb_top_acq.setup_ring();
  endtask

  task acq_ring_setup(bit enable);
    tb_top_acq.acq_ring_setup(enable);
  endtask

  // Records between the software read pointer and WPTR; RPTR moves only when asked
  task acq_ring_read(bit advance = 1);
    bit [31:0] wptr;
    longint unsigned ptr;
    rd(ring_reg(RING_ACQ, REG_RING_WPTR), wptr);
    ptr = acq_ring.rptr;
    while (ptr != 64'(wptr)) begin
      grd_beat_t beats[ACQ_BEATS];
      grd_acq_rec rec;
      for (int b = 0; b < ACQ_BEATS; b++) begin
        bit [31:0] addr;
        addr = (acq_ring.addr_of(ptr) + 32'(16 * b)) >> 4;
        beats[b] = mem_data.exists(addr) ? mem_data[addr] : '0;
      end
      rec = new();
      rec.unpack(beats);
      acq_got.push_back(rec);
      ptr = acq_ring.next(ptr);
    end
    if (advance) begin
      acq_ring.rptr = ptr;
      wr(ring_reg(RING_ACQ, REG_RING_RPTR), 32'(ptr));
    end
  endtask

  // ACQ_DONE comes when the record is handed to the ring writer, WPTR after its write response
  task acq_wait_record();
    for (int tries = 0; tries < 40 && acq_got.size() == 0; tries++) begin
      acq_ring_read();
      if (acq_got.size() == 0) repeat (50) @(posedge clk);
    end
  endtask

  // Request registers from the register model
  task acq_write_request(grd_acq_req r);
    bit [31:0] value;
    acq_regs.set_request(r);
    for (bit [11:0] offset = 12'hA00; offset <= 12'hA40; offset += 4) begin
      if (offset == 12'hA04 || offset == 12'hA08) continue;
      void'(acq_regs.read(offset, value));
      wr({4'h0, offset}, value);
    end
  endtask

  function grd_acq_req acq_request(int p, int slot, int len, int spc_log2, int noncoh, int dop_min,
                                             int bin_count, int fine_log2, longint unsigned start);
    grd_acq_req r;
    acq_regs.reset();
    r = acq_regs.request();
    r.port = p;
    r.code_slot = slot;
    r.len = len;
    r.spc_log2 = spc_log2;
    r.coh = 1;
    r.noncoh = noncoh;
    r.dop_min = dop_min;
    r.dop_bins = bin_count;
    r.fine_log2 = fine_log2;
    r.start = start;
    r.tag = test_rng.range(0, 255);
    r.thresh = 16 * 6;
    r.code_rate = 48'(64'd1 << (45 - spc_log2));
    r.aid_code = LOOP_AID_CODE;
    r.aid_shift = LOOP_AID_SHIFT;
    return r;
  endfunction

  // Index of the port's next sample edge, never below its write index
  function longint unsigned port_index(int p);
    return anchor_w[p] + (smp_edges[p] - anchor_edge[p]);
  endfunction

  // GO, which the model must also accept; the cache lookup happens here
  task acq_go(grd_acq_req r, string what, output bit hit);
    bit [1:0] resp;
    check(acq_model.check(r, 1, port_index(r.port)) == ACQ_DONE, $sformatf("testbench: %s would be refused", what));
    axil_write(REG_ACQ_CMD, 32'h1, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("%s: GO answered %0d", what, resp));
    hit = acq_model.lookup(r);
    note($sformatf("%s: GO, %s", what, r.describe()));
  endtask

  // Buffer levels of a capture from the front-end model
  function bit acq_levels(grd_acq_req r, output int x_i[], output int x_q[]);
    longint unsigned span;
    span = acq_model.capture_span(r);
    x_i = new[span];
    x_q = new[span];
    for (longint unsigned k = 0; k < span; k++) begin
      smp_t s;
      if (!fe.ports[r.port].lookup(r.start + k, s)) return 0;
      x_i[k] = s.erased ? 0 : 2 * int'(s.i) - 15;
      x_q[k] = s.erased ? 0 : 2 * int'(s.q) - 15;
    end
    return 1;
  endfunction

  // Core cycle at which the edge carrying a port index was sampled
  function longint unsigned index_cycle(int p, longint unsigned index);
    longint unsigned edge_number;
    edge_number = anchor_edge[p] + (index - anchor_w[p]);
    if (edge_number >= smp_log[p].size()) return 0;
    return smp_log[p][edge_number].core_cycle;
  endfunction

  // Wait for the ACQ_DONE interrupt of the next record, with its cycle
  task acq_wait_done(longint unsigned limit_cycles, string what, output longint unsigned done_cycle);
    bit [31:0] value;
    int unsigned seen;
    longint unsigned limit;
    seen = irq_rise.size();
    limit = cycle + limit_cycles;
    while (irq_rise.size() == seen && cycle < limit) @(posedge clk);
    if (irq_rise.size() == seen) begin
      fail($sformatf("%s: no ACQ_DONE interrupt within %0d cycles", what, limit_cycles));
      done_cycle = 0;
      return;
    end
    done_cycle = irq_rise[seen];
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_ACQ_DONE], $sformatf("%s: IRQ_ACQ_DONE not set with the interrupt", what));
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_ACQ_DONE);
    acq_records++;
  endtask

  // Expected result of a finished search, from the model over the front-end model's samples
  task acq_expect(grd_acq_req r, bit code[], bit hit, string what, output grd_acq_result res);
    int x_i[];
    int x_q[];
    for (int p = 0; p < NP; p++) feed_upto(p, smp_edges[p]);
    res = null;
    if (!acq_levels(r, x_i, x_q)) begin
      fail($sformatf("%s: the front-end model has not written the capture", what));
      return;
    end
    acq_model.decimate(r, x_i, x_q);
    res = acq_model.search(r, code, hit);
  endtask

  // The record of a search in the ring against the model, its hand-off checked by the command
  // model; returns the START words when one was issued and accepted
  task acq_check_record(grd_acq_req r, grd_acq_result res, string what, output bit started,
                                  output grd_cmd_words_t words);
    grd_acq_rec got;
    grd_acq_rec expected;
    cmd_t cmd;
    bit issued;
    cmd_reject_e verdict;
    string difference;
    started = 0;
    acq_wait_record();
    if (acq_got.size() == 0) begin
      fail($sformatf("%s: no record in the acquisition ring", what));
      return;
    end
    got = acq_got.pop_front();
    issued = got.flags[ACQ_FLAG_START];
    verdict = REJ_NONE;
    if (issued) begin
      longint unsigned w[];
      bit port_up[];
      if (!acq_model.handoff(r, res, got.target, cmd)) fail($sformatf("%s: START issued with T - E too large", what));
      words = make_cmd(OP_START, int'(cmd.ch), cmd.target, cmd.carr_rate, cmd.code_rate, cmd.sc_rate, cmd.carr_phase,
                       cmd.code_phase, cmd.sc_phase);
      // The target lies MARGIN ahead of the write index when the command was formed, so the
      // checks see an index at most that far back
      w = new[NP];
      port_up = new[NP];
      foreach (w[p]) begin
        w[p] = got.target - r.margin;
        port_up[p] = 1;
      end
      verdict = cmds.check(words, w, port_up);
      cmds.apply(words, verdict);
      started = verdict == REJ_NONE;
    end
    check(issued == (r.handoff_en && res.detect), $sformatf("%s: START issued %0d, detect %0d", what, issued,
                                                            res.detect));
    expected = acq_model.record(r, res, issued, got.target, verdict);
    difference = got.diff(expected);
    if (difference != "") fail($sformatf("%s: record (got/expected):%s", what, difference));
    note($sformatf("%s: best tau %0d dop %0d power %0d, floor %0d, detect %0d, START %0d at %0d", what,
                   res.peak_tau[0], res.peak_dop[0], res.peak_power[0], res.noise_floor, res.detect, issued,
                   got.target));
  endtask

  // Search time of the last search: ACQ_CYCLES against the formula, and the time from the
  // capture's last sample edge to the interrupt against the formula plus the crossing into the
  // core, the record's write and the interrupt (at most 400 cycles here)
  task acq_check_time(grd_acq_req r, longint unsigned done_cycle, string what, int verdict_slack = 0);
    bit [31:0] value;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned edge_cycle;
    longint unsigned measured;
    acq_model.search_time(r, lo, hi);
    rd(REG_ACQ_CYCLES, value);
    check(value >= lo && value <= hi, $sformatf("%s: ACQ_CYCLES %0d outside the formula's %0d to %0d", what, value,
                                                lo, hi));
    edge_cycle = index_cycle(r.port, r.start + acq_model.capture_span(r) - 1);
    measured = done_cycle - edge_cycle;
    note($sformatf("%s: search time %0d cycles by ACQ_CYCLES, %0d from the last capture edge to the interrupt; formula %0d to %0d",
                   what, value, measured, lo, hi));
    check(edge_cycle != 0 && measured >= lo && measured <= hi + 400 + verdict_slack,
          $sformatf("%s: %0d cycles from the capture's last edge to ACQ_DONE, formula %0d to %0d", what, measured, lo,
                    hi));
  endtask

  // First record of a run at or after an index in which the FLL had handed over, -1 if none
  function int handover_after(int ch, longint unsigned index, output int first);
    first = -1;
    foreach (got[ch][k])
      if (got[ch][k].index >= index) begin
        if (first < 0) first = k;
        if (got[ch][k].loop_word0[12] && !got[ch][k].loop.fll_mode) return k;
      end
    return -1;
  endfunction

  task acq_wait_idle(string what);
    bit [31:0] value;
    for (int tries = 0; tries < 200; tries++) begin
      rd(REG_ACQ_STATUS, value);
      if (!value[0]) return;
      repeat (20) @(posedge clk);
    end
    fail($sformatf("%s: ACQ_STATUS 0x%h still busy", what, value));
  endtask

  // The record at the host's read position once WPTR has moved exactly one record past it
  task acq_take(string what, output grd_acq_rec rec, output bit [31:0] wptr);
    grd_beat_t beats[ACQ_BEATS];
    rec = null;
    for (int tries = 0; tries < 100; tries++) begin
      rd(ring_reg(RING_ACQ, REG_RING_WPTR), wptr);
      if (64'(wptr) != acq_seen) break;
      repeat (20) @(posedge clk);
    end
    if (64'(wptr) != acq_ring.next(acq_seen)) begin
      fail($sformatf("%s: WPTR 0x%h, expected 0x%h", what, wptr, acq_ring.next(acq_seen)));
      return;
    end
    for (int b = 0; b < ACQ_BEATS; b++) begin
      bit [31:0] addr;
      addr = (acq_ring.addr_of(acq_seen) + 32'(16 * b)) >> 4;
      beats[b] = mem_data.exists(addr) ? mem_data[addr] : '0;
    end
    rec = new();
    rec.unpack(beats);
    acq_seen = acq_ring.next(acq_seen);
  endtask

  // Hand every record read so far back to the ring
  task acq_release();
    acq_ring.rptr = acq_seen;
    wr(ring_reg(RING_ACQ, REG_RING_RPTR), 32'(acq_seen));
  endtask

  // Lock supervisor words of a profile and of CFG_LOOP2
  function bit [31:0] lock0_word(int cn0_log2, int pl_log2, int pl_on, int pl_off, int confirm);
    return {8'(confirm), 8'(pl_off), 8'(pl_on), 4'(pl_log2), 4'(cn0_log2)};
  endfunction

  function bit [31:0] lock1_word(int cl_on, int cl_off);
    return {16'h0, 8'(cl_off), 8'(cl_on)};
  endfunction

  function bit [31:0] loop2_word(int cn0_ofs, int loss_limit);
    return {8'(loss_limit), 12'h0, 12'(cn0_ofs)};
  endfunction

  // A channel on satellite 0 whose profile is already written
  task use_channel(int ch, grd_tb_cfg_t c);
    chan_sat[ch] = 0;
    loop_used[ch] = 1;
    chan_samples[ch] = real'(lsat[0].len) / lsat[0].rho;
    cfgs[ch] = c;
    write_shadow(ch, c);
    cmds.shadow[ch] = to_shadow(c);
  endtask

  // START 100 chips off the satellite, so the channel sees noise and stops on loss of lock
  task start_lost(int ch, longint unsigned target);
    send(loop_start(ch, target, 0.0, 100.0, 0.0), $sformatf("START of channel %0d", ch));
    cmds.running[ch] = 1;
    reacq_watch[ch] = 1;
  endtask

  function int unsigned lock_stops(int ch);
    int unsigned count;
    count = 0;
    foreach (runners[ch].upds[k]) if (runners[ch].upds[k].stop) count++;
    return count;
  endfunction

  task wait_cause(int cause, longint unsigned limit_cycles, string what);
    bit [31:0] value;
    longint unsigned limit;
    limit = cycle + limit_cycles;
    forever begin
      rd(REG_IRQ_STATUS, value);
      if (value[cause]) return;
      if (cycle > limit) begin
        fail($sformatf("%s: interrupt cause %0d not set within %0d cycles", what, cause, limit_cycles));
        return;
      end
      repeat (200) @(posedge clk);
    end
  endtask

  // The next loss of lock, which must be channel ch's, through the queue model: IRQ_REACQ, the
  // queue count, the drop counter and the engine state against it
  task expect_request(int ch, grd_reacq_fate_e planned, bit busy, string what);
    longint unsigned w_end[NP];
    longint unsigned now;
    bit [31:0] value;
    acq_reacq_t e;
    grd_reacq_fate_e fate;
    wait_cause(IRQ_REACQ, 2_000_000, what);
    run_models(w_end);
    read_tb_now(now);
    foreach (reacq_watch[c])
      if (c != ch && reacq_watch[c] && lock_stops(c) > reacq_handled[c])
        fail($sformatf("%s: channel %0d stopped before channel %0d", what, c, ch));
    if (!reacq_watch[ch] || lock_stops(ch) != reacq_handled[ch] + 1 || runners[ch].running) begin
      fail($sformatf("%s: the model has no new lock stop of channel %0d", what, ch));
      return;
    end
    rd(ch_reg(ch, REG_CH_STATE), value);
    check(!value[0] && value[3:1] == 3'(STOP_LOCK), $sformatf("%s: CH_STATE 0x%h, expected stopped with LOCK", what,
                                                              value));

    // The request carries the configuration of the stopping dump
    e = '0;
    e.ch = CH_W'(ch);
    e.port = runners[ch].cfg.port;
    e.code_slot = runners[ch].cfg.code_slot;
    e.code_len = runners[ch].cfg.code_len;
    e.boc_ratio = runners[ch].cfg.boc_ratio;
    e.boc_cos = runners[ch].cfg.boc_cos;
    fate = reacq_queue.request(e);
    check(fate == planned, $sformatf("testbench: %s is %s in the model, planned %s", what, fate.name(),
                                     planned.name()));
    note($sformatf("%s: channel %0d stopped at index %0d, request %s, %0d queued, %0d dropped", what, ch,
                   runners[ch].dumps[runners[ch].dumps.size()-1].index, fate.name(), reacq_queue.queued(),
                   reacq_queue.drops));

    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_REACQ] && !value[IRQ_ACQ_DONE], $sformatf("%s: IRQ_STATUS 0x%h", what, value));

    // Every request raises o_irq while IRQ_REACQ is enabled, whatever its fate
    rd(REG_IRQ_ENABLE, value);
    check(!value[IRQ_REACQ] || irq === 1'b1, $sformatf("%s: o_irq %b with IRQ_REACQ set and enabled", what, irq));
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_REACQ);
    rd(REG_ACQ_STATUS, value);
    check(value[0] == busy && int'(value[18:16]) == reacq_queue.queued(),
          $sformatf("%s: ACQ_STATUS 0x%h, expected busy %0d with %0d queued", what, value, busy, reacq_queue.queued()));
    rd(REG_ACQ_REACQ_DROPS, value);
    check(value == reacq_queue.drops, $sformatf("%s: ACQ_REACQ_DROPS %0d, expected %0d", what, value,
                                                reacq_queue.drops));
    acq_ring_read();
    check(acq_got.size() == 0, $sformatf("%s: %0d acquisition records", what, acq_got.size()));

    reacq_handled[ch]++;
    reacq_watch[ch] = 0;
    cmds.running[ch] = 0;
    cmds.queue[ch].delete();
    cmds.newest_valid[ch] = 0;
    run_settle[ch].push_back(now);
  endtask
endclass
