// Acquisition at the top: a search hands off to a channel that pulls in and tracks, a full, a
// disabled and a wrapping acquisition ring, a port reset during the capture, the search time of
// the build and the reacquisition queue; +CASE=<name> picks the case
module tb_top_acq;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "grd_loop_top.svh"

`ifdef GRD_TOP_LARGE
  localparam int FFT_N = LARGE_FFT_POINTS;
`else
  localparam int FFT_N = SMALL_FFT_POINTS;
`endif
  localparam real       BIN_HZ = 4.092e6 / real'(FFT_N);
  localparam bit [15:0] REG_ACQ_CMD = 16'h0A04;
  localparam bit [15:0] REG_ACQ_STATUS = 16'h0A08;
  localparam bit [15:0] REG_ACQ_CYCLES = 16'h0A50;
  localparam bit [15:0] REG_ACQ_RECORDS = 16'h0A54;
  localparam bit [31:0] ACQ_RING_BASE = 32'h9000_0000;
  localparam int        ACQ_RING_LOG2 = 12;

  grd_acq_model  acq_model;
  grd_acq_regs   acq_regs;
  grd_ring_model acq_ring;
  grd_acq_rec    acq_got[$];
  int unsigned   acq_records = 0;
  string         case_name;

  // Acquisition ring: enabled, or set up but left disabled
  task automatic acq_ring_setup(bit enable);
    acq_ring = new(RING_ACQ, 16 * ACQ_BEATS);
    acq_ring.base = ACQ_RING_BASE;
    acq_ring.size_log2 = ACQ_RING_LOG2;
    wr(ring_reg(RING_ACQ, REG_RING_CTRL), 32'(ACQ_RING_LOG2) << 8);
    wr(ring_reg(RING_ACQ, REG_RING_BASE), ACQ_RING_BASE);
    wr(ring_reg(RING_ACQ, REG_RING_CTRL), (32'(ACQ_RING_LOG2) << 8) | 32'h2);
    if (enable) wr(ring_reg(RING_ACQ, REG_RING_CTRL), (32'(ACQ_RING_LOG2) << 8) | 32'h1);
  endtask

  // Records between the software read pointer and WPTR; RPTR moves only when asked
  task automatic acq_ring_read(bit advance = 1);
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
  task automatic acq_wait_record();
    for (int tries = 0; tries < 40 && acq_got.size() == 0; tries++) begin
      acq_ring_read();
      if (acq_got.size() == 0) repeat (50) @(posedge clk);
    end
  endtask

  // Request registers from the register model
  task automatic acq_write_request(grd_acq_req r);
    bit [31:0] value;
    acq_regs.set_request(r);
    for (bit [11:0] offset = 12'hA00; offset <= 12'hA44; offset += 4) begin
      if (offset == 12'hA04 || offset == 12'hA08) continue;
      void'(acq_regs.read(offset, value));
      wr({4'h0, offset}, value);
    end
  endtask

  function automatic grd_acq_req acq_request(int p, int slot, int len, int spc_log2, int noncoh, int dop_min,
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
  function automatic longint unsigned port_index(int p);
    return anchor_w[p] + (smp_edges[p] - anchor_edge[p]);
  endfunction

  // GO, which the model must also accept; the cache lookup happens here
  task automatic acq_go(grd_acq_req r, string what, output bit hit);
    bit [1:0] resp;
    check(acq_model.check(r, 1, port_index(r.port)) == ACQ_DONE, $sformatf("testbench: %s would be refused", what));
    axil_write(REG_ACQ_CMD, 32'h1, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("%s: GO answered %0d", what, resp));
    hit = acq_model.lookup(r);
    note($sformatf("%s: GO, %s", what, r.describe()));
  endtask

  // Buffer levels of a capture from the front-end model
  function automatic bit acq_levels(grd_acq_req r, output int x_i[], output int x_q[]);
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
  function automatic longint unsigned index_cycle(int p, longint unsigned index);
    longint unsigned edge_number;
    edge_number = anchor_edge[p] + (index - anchor_w[p]);
    if (edge_number >= smp_log[p].size()) return 0;
    return smp_log[p][edge_number].core_cycle;
  endfunction

  // Wait for the ACQ_DONE interrupt of the next record, with its cycle
  task automatic acq_wait_done(longint unsigned limit_cycles, string what, output longint unsigned done_cycle);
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
  task automatic acq_expect(grd_acq_req r, bit code[], bit hit, string what, output grd_acq_result res);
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
  task automatic acq_check_record(grd_acq_req r, grd_acq_result res, string what, output bit started,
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
  task automatic acq_check_time(grd_acq_req r, longint unsigned done_cycle, string what, int verdict_slack = 0);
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

  task automatic acq_init();
    loop_init();
    acq_model = new(FFT_N, NP);
    acq_regs = new(FFT_N);
    acq_ring_setup(1);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    wr(REG_IRQ_ENABLE, 32'(1) << IRQ_ACQ_DONE);
  endtask

  // A search hands off to channel 5, which pulls in through FLL and PLL and tracks. The code runs
  // at 2.046 Mchip/s (two decimated samples a chip) so that the loop updates come every 4,096
  // samples.
  task automatic case_handoff(bit reacquire);
    loop_design_t d;
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    bit started;
    bit hit;
    longint unsigned done_cycle;
    int k;
    add_loop_sat(0, '{port: 0, slot: 0, len: 256, boc_ratio: 0, boc_cos: 0, rho: 0.0625, doppler: 1.37 * BIN_HZ,
                       doppler_dot: 0.0, data_epochs: 0}, 1.0);
    // Updates come every 4,096 samples, so the PLL gets B T = 0.1 to settle within some 30 of them
    d = default_design(256.0 / 0.0625, sample_rate());
    d.pll_bw = 0.1 * sample_rate() / (256.0 / 0.0625);
    setup_loop_channel(5, 0, loop_cfg(5, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 0, 0, 0)), d);
    anchor_loop_ports();

    r = acq_request(0, 0, 256, 1, 2, 0, 3, 2, anchor_w[0] + 1000);
    r.handoff_en = 1;
    r.handoff_ch = 5;
    acq_write_request(r);
    acq_go(r, "search for channel 5", hit);
    consume_loop();
    acq_wait_done(2_000_000, "search for channel 5", done_cycle);
    acq_expect(r, lgen[0].code, hit, "search for channel 5", res);
    if (res == null) return;
    acq_check_record(r, res, "search for channel 5", started, words);
    acq_check_time(r, done_cycle, "search for channel 5", 200);
    if (!started) begin
      fail("no START accepted for channel 5");
      return;
    end
    runners[5].add_cmd(words, to_chan_cfg(cfgs[5]));
    cmds.running[5] = 1;

    wait_samples(0, reacquire ? 100_000 : 240_000);
    if (reacquire) begin
      lose_and_reacquire();
      return;
    end
    check_all_records();
    k = handover_record(5);
    note($sformatf("channel 5: FLL handed over after record %0d", k));
    check(k > 0 && k <= 30, $sformatf("channel 5: FLL handed over after record %0d", k));
    check_lock(5, 15, 0.05, 0.05, "hand-off from acquisition");
  endtask

  // First record of a run at or after an index in which the FLL had handed over, -1 if none
  function automatic int handover_after(int ch, longint unsigned index, output int first);
    first = -1;
    foreach (got[ch][k])
      if (got[ch][k].index >= index) begin
        if (first < 0) first = k;
        if (got[ch][k].loop_word0[12] && !got[ch][k].loop.fll_mode) return k;
      end
    return -1;
  endfunction

  // The satellite jumps in code phase and Doppler, as after a blockage, so channel 5 loses it.
  // The host stops the channel and serves the reacquisition with a search that hands off to it.
  task automatic lose_and_reacquire();
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    bit started;
    bit hit;
    bit [31:0] value;
    longint unsigned done_cycle;
    longint unsigned now;
    longint unsigned restart;
    int k;
    int first;
    begin
      real t;
      real old_freq;
      t = (smp_next_due[0] - smp_pause_total) * 1.0e-9;
      old_freq = lgen[0].carr_freq;
      // Same phase at the jump, new slope: the carrier stays continuous
      lgen[0].carr_freq = old_freq + 0.55 * BIN_HZ;
      lgen[0].carr_phase0 -= 0.55 * BIN_HZ * t;
      lgen[0].code_phase0 += 97.3 - LOOP_AID_RATIO * 0.55 * BIN_HZ * t;
    end
    wait_samples(0, 40_000);

    read_tb_now(now);
    send(make_cmd(OP_STOP, 5, 0, 0, 0, 0, 0, 0, 0), "STOP of channel 5 after the loss");
    runners[5].stop_valid = 1;
    runners[5].stop_block = (now >> 8) + 1;
    run_settle[5].push_back(256 * ((now >> 8) - 3));
    cmds.running[5] = 0;
    wait_samples(0, 2000);
    rd(ch_reg(5, REG_CH_STATE), value);
    check(value[0] == 0 && value[3:1] == STOP_HOST, $sformatf("channel 5 CH_STATE 0x%h after STOP", value));

    r = acq_request(0, 0, 256, 1, 2, 1, 2, 2, port_index(0) + 500);
    r.handoff_en = 1;
    r.handoff_ch = 5;
    acq_write_request(r);
    acq_go(r, "reacquisition of channel 5", hit);
    check(hit, "reacquisition of channel 5: the cached spectra of the first search were not reused");
    acq_wait_done(2_000_000, "reacquisition of channel 5", done_cycle);
    acq_expect(r, lgen[0].code, hit, "reacquisition of channel 5", res);
    if (res == null) return;
    acq_check_record(r, res, "reacquisition of channel 5", started, words);
    if (!started) begin
      fail("no START accepted for the reacquisition of channel 5");
      return;
    end
    restart = {words[3], words[2]};
    runners[5].add_cmd(words, to_chan_cfg(cfgs[5]));
    cmds.running[5] = 1;

    wait_samples(0, 200_000);
    check_all_records();
    k = handover_after(5, restart, first);
    note($sformatf("channel 5: FLL handed over %0d records after the reacquisition START", k - first));
    check(first >= 0 && k > first && k - first <= 30, $sformatf("channel 5: no FLL hand-over after the reacquisition (record %0d)", k));
    check_lock(5, 15, 0.05, 0.05, "reacquisition");
  endtask

  // Records meeting a full and a disabled ring are dropped and counted; ACQ_DONE and
  // ACQ_RECORDS still count them
  task automatic case_ring_full();
    grd_sat sat;
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    bit started;
    bit hit;
    bit [31:0] value;
    longint unsigned done_cycle;
    sat = gen.add_sat(0, 2, 256, 1.0, 1.0 * BIN_HZ);
    load_code(2, sat.code, image);
    anchor_loop_ports();

    for (int n = 0; n < 4; n++) begin
      string what;
      what = $sformatf("search %0d", n);
      // Search 1 meets a full ring (RPTR one record ahead of WPTR), search 2 a disabled ring
      if (n == 1) wr(ring_reg(RING_ACQ, REG_RING_RPTR), 32'(acq_ring.next(acq_ring.rptr)));
      if (n == 2) begin
        wr(ring_reg(RING_ACQ, REG_RING_RPTR), 32'(acq_ring.rptr));
        wr(ring_reg(RING_ACQ, REG_RING_CTRL), 32'(ACQ_RING_LOG2) << 8);
      end
      if (n == 3) wr(ring_reg(RING_ACQ, REG_RING_CTRL), (32'(ACQ_RING_LOG2) << 8) | 32'h1);
      if (n == 1) begin
        rd(ring_reg(RING_ACQ, REG_RING_STATUS), value);
        check(value[1], $sformatf("ring not FULL with RPTR one record ahead (RING_STATUS 0x%h)", value));
      end
      r = acq_request(0, 2, 256, 2, 1, 0, 2, 0, port_index(0) + 500);
      acq_write_request(r);
      acq_go(r, what, hit);
      acq_wait_done(2_000_000, what, done_cycle);
      rd(REG_ACQ_RECORDS, value);
      check(value == acq_records, $sformatf("%s: ACQ_RECORDS %0d, expected %0d", what, value, acq_records));
      repeat (200) @(posedge clk);
      rd(ring_reg(RING_ACQ, REG_RING_DROPS), value);
      check(value == ((n == 0) ? 0 : (n == 1) ? 1 : 2), $sformatf("%s: RING_DROPS %0d", what, value));
      if (n == 0 || n == 3) begin
        acq_expect(r, sat.code, hit, what, res);
        if (res != null) acq_check_record(r, res, what, started, words);
      end else begin
        bit [31:0] wptr;
        rd(ring_reg(RING_ACQ, REG_RING_WPTR), wptr);
        check(64'(wptr) == acq_ring.rptr, $sformatf("%s: WPTR moved to 0x%h on a dropped record", what, wptr));
        acq_expect(r, sat.code, hit, what, res);
      end
    end
  endtask

  // A reset of port 1's sample domain during its capture ends the search with PORT; port 0 is
  // searched meanwhile, and port 1 is searched again once it is back
  task automatic case_port_reset();
    grd_sat sat0;
    grd_sat sat1;
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    bit started;
    bit hit;
    bit [31:0] value;
    longint unsigned done_cycle;
    longint unsigned reset_edge;
    sat0 = gen.add_sat(0, 2, 256, 1.0, 1.0 * BIN_HZ);
    sat1 = gen.add_sat(1, 3, 256, 1.0, 2.0 * BIN_HZ);
    load_code(2, sat0.code, image);
    load_code(3, sat1.code, image);
    anchor_loop_ports();

    r = acq_request(1, 3, 256, 2, 1, 1, 2, 0, port_index(1) + 300);
    acq_write_request(r);
    acq_go(r, "port 1 reset during its capture", hit);
    wait_samples(1, 300 + int'(acq_model.capture_span(r) / 2));
    reset_edge = smp_edges[1];
    smp_rst_req[1] = 0;
    acq_wait_done(20_000, "port 1 reset during its capture", done_cycle);
    acq_wait_record();
    if (acq_got.size() != 0) begin
      grd_acq_rec got;
      grd_acq_result cut;
      string difference;
      got = acq_got.pop_front();
      cut = new();
      cut.status = ACQ_PORT;
      cut.cache_hit = hit;
      difference = got.diff(acq_model.record(r, cut, 0, 0, REJ_NONE));
      if (difference != "") fail($sformatf("port 1 reset: record (got/expected):%s", difference));
    end else begin
      fail("port 1 reset: no record");
    end
    // The cache state after a cut search is not specified, so it is flushed
    wr(REG_ACQ_CMD, 32'h4);
    acq_model.flush();

    // Port 0 while port 1 is held in reset
    r = acq_request(0, 2, 256, 2, 1, 0, 2, 0, port_index(0) + 300);
    acq_write_request(r);
    acq_go(r, "port 0 while port 1 is in reset", hit);
    acq_wait_done(2_000_000, "port 0 while port 1 is in reset", done_cycle);
    acq_expect(r, sat0.code, hit, "port 0 while port 1 is in reset", res);
    if (res != null) acq_check_record(r, res, "port 0 while port 1 is in reset", started, words);

    smp_rst_req[1] = 1;
    wait_port_up(1);
    reanchor_port(1, reset_edge);
    r = acq_request(1, 3, 256, 2, 1, 1, 2, 0, port_index(1) + 300);
    acq_write_request(r);
    acq_go(r, "port 1 after its reset", hit);
    acq_wait_done(2_000_000, "port 1 after its reset", done_cycle);
    acq_expect(r, sat1.code, hit, "port 1 after its reset", res);
    if (res != null) acq_check_record(r, res, "port 1 after its reset", started, words);
    rd(REG_ACQ_STATUS, value);
    check(value[0] == 0, $sformatf("ACQ_STATUS 0x%h: still busy", value));
  endtask

  // Search time of a GPS C/A-like search against the formula
  task automatic case_timing();
    grd_sat sat;
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    bit started;
    bit hit;
    longint unsigned done_cycle;
    sat = gen.add_sat(0, 4, 1023, 0.25, 1.5 * BIN_HZ);
    load_code(4, sat.code, image);
    anchor_loop_ports();
    r = acq_request(0, 4, 1023, 2, 1, 1, 2, 1, port_index(0) + 300);
    acq_write_request(r);
    acq_go(r, "C/A-like search", hit);
    acq_wait_done(3_000_000, "C/A-like search", done_cycle);
    acq_expect(r, sat.code, hit, "C/A-like search", res);
    if (res == null) return;
    acq_check_record(r, res, "C/A-like search", started, words);
    acq_check_time(r, done_cycle, "C/A-like search");
  endtask

  localparam bit [15:0] REG_ACQ_CTRL = 16'h0A00;
  localparam bit [15:0] REG_ACQ_REACQ_DROPS = 16'h0A4C;
  localparam int        ACQ_REC_BYTES = 16 * ACQ_BEATS;
  localparam int        WRAP_RECORDS = 200;

  // Next record the host has not read yet; it may run ahead of RPTR
  longint unsigned acq_seen = 0;

  task automatic acq_wait_idle(string what);
    bit [31:0] value;
    for (int tries = 0; tries < 200; tries++) begin
      rd(REG_ACQ_STATUS, value);
      if (!value[0]) return;
      repeat (20) @(posedge clk);
    end
    fail($sformatf("%s: ACQ_STATUS 0x%h still busy", what, value));
  endtask

  // The record at the host's read position once WPTR has moved exactly one record past it
  task automatic acq_take(string what, output grd_acq_rec rec, output bit [31:0] wptr);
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
  task automatic acq_release();
    acq_ring.rptr = acq_seen;
    wr(ring_reg(RING_ACQ, REG_RING_RPTR), 32'(acq_seen));
  endtask

  // The acquisition ring of 64 slots wraps three times while the host reads every record and
  // frees them in bursts of 1 to 63. Full searches fill the slots on either side of each wrap
  // and every sixteenth slot. The others are ended by ABORT before their START or early in the
  // capture, which gives a record within a few thousand cycles. The cache state after an ABORT
  // is not specified, so it is flushed.
  task automatic case_ring_wrap();
    grd_sat sat;
    int holds[5] = '{1, 3, 63, 8, 30};
    int hold_next;
    int unread;
    int searches;
    bit thresh_expected;
    bit [31:0] value;
    int burst_count;
    int thresh_count;
    int full_count;
    sat = gen.add_sat(0, 2, 256, 1.0, 1.0 * BIN_HZ);
    load_code(2, sat.code, image);
    anchor_loop_ports();
    acq_ring.thresh = 32 * ACQ_REC_BYTES;
    wr(ring_reg(RING_ACQ, REG_RING_THRESH), acq_ring.thresh);
    hold_next = 0;
    unread = 0;
    searches = 0;
    thresh_expected = 0;
    thresh_count = 0;
    full_count = 0;

    for (int n = 0; n < WRAP_RECORDS; n++) begin
      string what;
      bit full_search;
      bit in_capture;
      bit hit;
      bit [1:0] resp;
      bit [31:0] wptr;
      longint unsigned done_cycle;
      grd_acq_req r;
      grd_acq_result res;
      grd_acq_rec got_rec;
      string difference;
      full_search = (n % 64) <= 1 || (n % 64) >= 62 || n % 16 == 8;
      in_capture = n % 2 == 1;
      if (full_search) what = $sformatf("record %0d (search)", n);
      else if (in_capture) what = $sformatf("record %0d (ABORT in the capture)", n);
      else what = $sformatf("record %0d (ABORT before START)", n);
      acq_wait_idle(what);

      if (full_search) begin
        r = acq_request(0, 2, 256, 2, 1, n % 2, 1 + n % 2, 0, port_index(0) + 200);
        acq_write_request(r);
        acq_go(r, what, hit);
        acq_wait_done(2_000_000, what, done_cycle);
        acq_expect(r, sat.code, hit, what, res);
        if (res == null) return;
        check(res.detect, $sformatf("testbench: %s finds no signal in the model", what));
        searches++;
      end else begin
        r = acq_request(0, 2, 256, 2, 1, 0, 1, 0, port_index(0) + (in_capture ? 200 : 4000));
        acq_write_request(r);
        acq_go(r, what, hit);
        if (in_capture) wait_samples(0, 600);
        axil_write(REG_ACQ_CMD, 32'h2, resp);
        check(resp == AXI_RESP_OKAY, $sformatf("%s: ABORT answered %0d", what, resp));
        acq_wait_done(40_000, what, done_cycle);
        res = new();
        res.status = ACQ_ABORT;
        res.cache_hit = hit;
      end

      acq_take(what, got_rec, wptr);
      if (got_rec == null) return;
      difference = got_rec.diff(acq_model.record(r, res, 0, 0, REJ_NONE));
      if (difference != "") fail($sformatf("%s: record (got/expected):%s", what, difference));
      rd(REG_ACQ_STATUS, value);
      check(value[7:4] == 4'(res.status), $sformatf("%s: ACQ_STATUS 0x%h, last status %0d expected", what, value,
                                                    res.status));

      // Threshold cause and FULL as the advance left them
      thresh_expected = thresh_expected || acq_ring.thresh_hit(64'(wptr));
      rd(REG_IRQ_STATUS, value);
      check(value[IRQ_ACQ_RING] == thresh_expected,
            $sformatf("%s: IRQ_ACQ_RING %0d with a fill of %0d bytes after WPTR 0x%h", what, value[IRQ_ACQ_RING],
                      acq_ring.fill(64'(wptr)), wptr));
      if (value[IRQ_ACQ_RING]) begin
        wr(REG_IRQ_STATUS, 32'(1) << IRQ_ACQ_RING);
        thresh_count++;
      end
      thresh_expected = 0;
      rd(ring_reg(RING_ACQ, REG_RING_STATUS), value);
      check(value[1] == acq_ring.full_at(64'(wptr)), $sformatf("%s: RING_STATUS 0x%h with %0d records unread", what,
                                                               value, acq_ring.fill(64'(wptr)) / ACQ_REC_BYTES));
      if (value[1]) full_count++;

      if (!full_search) begin
        acq_wait_idle(what);
        axil_write(REG_ACQ_CMD, 32'h4, resp);
        check(resp == AXI_RESP_OKAY, $sformatf("%s: FLUSH answered %0d", what, resp));
        acq_model.flush();
      end

      unread++;
      if (unread >= holds[hold_next]) begin
        acq_release();
        unread = 0;
        hold_next = (hold_next + 1) % 5;
      end
    end
    acq_release();
    note($sformatf("%0d records, %0d of them full searches, WPTR wrapped %0d times, %0d threshold interrupts, FULL seen %0d times",
                   WRAP_RECORDS, searches, WRAP_RECORDS * ACQ_REC_BYTES >> ACQ_RING_LOG2, thresh_count, full_count));
    check(thresh_count > 0 && full_count > 0, "testbench: the ring never reached its threshold or FULL");

    rd(ring_reg(RING_ACQ, REG_RING_DROPS), value);
    check(value == 0, $sformatf("RING_DROPS %0d", value));
    rd(REG_ACQ_RECORDS, value);
    check(value == WRAP_RECORDS, $sformatf("ACQ_RECORDS %0d, expected %0d", value, WRAP_RECORDS));
    burst_count = 0;
    foreach (mem_bursts[k]) begin
      bit [31:0] expected_addr;
      if (mem_bursts[k].id != 4'(RING_ACQ)) continue;
      expected_addr = acq_ring.addr_of(64'(burst_count * ACQ_REC_BYTES) & (acq_ring.size() - 1));
      check(mem_bursts[k].addr == expected_addr && mem_bursts[k].beats == ACQ_BEATS,
            $sformatf("acquisition burst %0d at 0x%08h with %0d beats, expected 0x%08h with %0d", burst_count,
                      mem_bursts[k].addr, mem_bursts[k].beats, expected_addr, ACQ_BEATS));
      burst_count++;
    end
    check(burst_count == WRAP_RECORDS, $sformatf("%0d acquisition bursts for %0d records", burst_count, WRAP_RECORDS));
  endtask

  // Lock supervisor words of a profile and of CFG_LOOP2
  function automatic bit [31:0] lock0_word(int cn0_log2, int pl_log2, int pl_on, int pl_off, int confirm);
    return {8'(confirm), 8'(pl_off), 8'(pl_on), 4'(pl_log2), 4'(cn0_log2)};
  endfunction

  function automatic bit [31:0] lock1_word(int cl_on, int cl_off);
    return {16'h0, 8'(cl_off), 8'(cl_on)};
  endfunction

  function automatic bit [31:0] loop2_word(int cn0_ofs, int loss_limit);
    return {8'(loss_limit), 12'h0, 12'(cn0_ofs)};
  endfunction

  // Channels that stop with REACQ_EN clear and set, with the samples between their STARTs
  localparam int HOST_CHANNELS[2] = '{1, 2};
  localparam int QUEUE_CHANNELS[5] = '{3, 4, 5, 6, 7};
  localparam int STAGGER = 6144;

  grd_acq_reacq_queue reacq_queue;
  bit                 reacq_watch[NC];
  int unsigned        reacq_handled[NC];

  // A channel on satellite 0 whose profile is already written
  task automatic use_channel(int ch, grd_tb_cfg_t c);
    chan_sat[ch] = 0;
    loop_used[ch] = 1;
    chan_samples[ch] = real'(lsat[0].len) / lsat[0].rho;
    cfgs[ch] = c;
    write_shadow(ch, c);
    cmds.shadow[ch] = to_shadow(c);
  endtask

  // START 100 chips off the satellite, so the channel sees noise and stops on loss of lock
  task automatic start_lost(int ch, longint unsigned target);
    send(loop_start(ch, target, 0.0, 100.0, 0.0), $sformatf("START of channel %0d", ch));
    cmds.running[ch] = 1;
    reacq_watch[ch] = 1;
  endtask

  function automatic int unsigned lock_stops(int ch);
    int unsigned count;
    count = 0;
    foreach (runners[ch].upds[k]) if (runners[ch].upds[k].stop) count++;
    return count;
  endfunction

  task automatic wait_cause(int cause, longint unsigned limit_cycles, string what);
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
  task automatic expect_request(int ch, grd_reacq_fate_e planned, bit busy, string what);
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

  // Reacquisition requests raised by losses of lock of channels started off the satellite.
  // Channels 1 and 2 stop while REACQ_EN is clear, so their requests are left to the host.
  // Channels 3 to 7 stop while REACQ_EN is set and a host search waits for its START: four are
  // queued and the fifth is dropped. REACQ_EN is then cleared and the host search aborted, and
  // the queue must hold its four entries, also through a loss of channel 1 that is not queued.
  // Setting REACQ_EN serves the entries in order, each searched with its own port, code slot,
  // LEN and BOC fields (the registers and the shadows hold decoys) and handed off to its channel.
  task automatic case_reacq_queue();
    loop_design_t d;
    grd_tb_cfg_t lost;
    grd_tb_cfg_t tracked;
    grd_tb_cfg_t decoy;
    grd_acq_req regs_req;
    grd_acq_req go_req;
    grd_acq_result res;
    grd_acq_rec got_rec;
    bit decoy_code[];
    bit hit;
    bit [1:0] resp;
    bit [31:0] value;
    longint unsigned base;
    longint unsigned start_min;
    string difference;
    real samples;

    add_loop_sat(0, '{port: 0, slot: 0, len: 256, boc_ratio: 0, boc_cos: 0, rho: 0.125, doppler: 1.37 * BIN_HZ,
                       doppler_dot: 0.0, data_epochs: 0}, 0.5);
    decoy_code = new[300];
    foreach (decoy_code[b]) decoy_code[b] = test_rng.chance(50);
    load_code(7, decoy_code, image);

    // Code lock is out of reach on noise, so a channel stops after 16 dumps (LOSS_LIMIT 1)
    samples = 256.0 / 0.125;
    d = default_design(samples, sample_rate());
    begin
      bit [31:0] words[LOOP_PROFILE_WORDS];
      design_profile(d, samples, sample_rate(), words);
      words[14] = lock0_word(2, 2, 60, 90, 4);
      words[15] = lock1_word(65, 60);
      write_profile(0, words);
    end
    lost = loop_cfg(0, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 0, 0, 0));
    lost.code_ofs[7] = -512;
    lost.loop[2] = loop2_word(int'(100.0 * $log10(sample_rate() / samples)), 1);
    tracked = lost;
    tracked.loop[2][31:24] = 0;
    decoy = default_cfg(1, 7, 300);
    for (int ch = 1; ch <= 7; ch++) use_channel(ch, lost);

    // Search settings from the registers, decoys in the fields that the entries give
    reacq_queue = new();
    regs_req = acq_request(1, 7, 300, 0, 1, 1, 1, 2, 0);
    regs_req.boc_ratio = 1;
    regs_req.boc_cos = 1;
    regs_req.handoff_ch = 9;
    acq_write_request(regs_req);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    wr(REG_IRQ_ENABLE, (32'(1) << IRQ_REACQ) | (32'(1) << IRQ_ACQ_DONE));
    anchor_loop_ports();
    consume_loop();

    // Losses while REACQ_EN is clear
    base = (anchor_w[0] + 1000) & ~64'd3;
    for (int k = 0; k < 2; k++) start_lost(HOST_CHANNELS[k], base + 64'(k * STAGGER));
    for (int k = 0; k < 2; k++)
      expect_request(HOST_CHANNELS[k], REACQ_HOST, 0, $sformatf("loss of channel %0d with REACQ_EN clear",
                                                                HOST_CHANNELS[k]));

    // Five losses while REACQ_EN is set and a host search waits for its START
    wr(REG_ACQ_CTRL, 32'h2);
    void'(acq_regs.write(12'hA00, 32'h2));
    reacq_queue.set_enable(1);
    go_req = regs_req.copy();
    go_req.start = port_index(1) + 150_000;
    acq_write_request(go_req);
    acq_go(go_req, "host search", hit);
    base = (port_index(0) + 1000) & ~64'd3;
    for (int k = 0; k < 5; k++) start_lost(QUEUE_CHANNELS[k], base + 64'(k * STAGGER));
    wait_samples(0, 1000 + 4 * STAGGER + 4096);
    for (int k = 0; k < 5; k++) begin
      write_shadow(QUEUE_CHANNELS[k], decoy);
      cmds.shadow[QUEUE_CHANNELS[k]] = to_shadow(decoy);
    end
    for (int k = 0; k < 5; k++)
      expect_request(QUEUE_CHANNELS[k], (k < ACQ_REACQ_DEPTH) ? REACQ_QUEUED : REACQ_DROPPED, 1,
                     $sformatf("loss of channel %0d during the host search", QUEUE_CHANNELS[k]));

    // REACQ_EN cleared and the host search aborted: the entries wait
    wr(REG_ACQ_CTRL, 32'h0);
    void'(acq_regs.write(12'hA00, 32'h0));
    reacq_queue.set_enable(0);
    axil_write(REG_ACQ_CMD, 32'h2, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("ABORT of the host search answered %0d", resp));
    wait_cause(IRQ_ACQ_DONE, 40_000, "ABORT of the host search");
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_ACQ_DONE);
    acq_wait_record();
    if (acq_got.size() == 0) begin
      fail("no record of the aborted host search");
      return;
    end
    got_rec = acq_got.pop_front();
    res = new();
    res.status = ACQ_ABORT;
    res.cache_hit = hit;
    difference = got_rec.diff(acq_model.record(go_req, res, 0, 0, REJ_NONE));
    if (difference != "") fail($sformatf("aborted host search: record (got/expected):%s", difference));
    acq_wait_idle("aborted host search");
    axil_write(REG_ACQ_CMD, 32'h4, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("FLUSH answered %0d", resp));
    acq_model.flush();
    repeat (20_000) @(posedge clk);
    rd(REG_ACQ_STATUS, value);
    check(!value[0] && int'(value[18:16]) == reacq_queue.queued(),
          $sformatf("ACQ_STATUS 0x%h with REACQ_EN clear, expected idle with %0d queued", value, reacq_queue.queued()));
    acq_ring_read();
    check(acq_got.size() == 0, $sformatf("%0d acquisition records with REACQ_EN clear", acq_got.size()));
    start_lost(1, (port_index(0) + 1000) & ~64'd3);
    expect_request(1, REACQ_HOST, 0, "second loss of channel 1, queue full and REACQ_EN clear");

    // The host restores the shadows of the queued channels for the hand-off, then sets REACQ_EN
    for (int k = 0; k < ACQ_REACQ_DEPTH; k++) begin
      write_shadow(QUEUE_CHANNELS[k], tracked);
      cmds.shadow[QUEUE_CHANNELS[k]] = to_shadow(tracked);
      cfgs[QUEUE_CHANNELS[k]] = tracked;
    end
    start_min = port_index(0);
    wr(REG_ACQ_CTRL, 32'h3);
    void'(acq_regs.write(12'hA00, 32'h3));
    reacq_queue.set_enable(1);

    for (int k = 0; k < ACQ_REACQ_DEPTH; k++) begin
      acq_reacq_t e;
      grd_acq_req r;
      grd_cmd_words_t words;
      bit started;
      string what;
      int ch;
      if (!reacq_queue.take(0, e)) begin
        fail("testbench: the queue model has no entry to serve");
        return;
      end
      ch = int'(e.ch);
      what = $sformatf("reacquisition %0d (channel %0d)", k, ch);
      check(ch == QUEUE_CHANNELS[k], $sformatf("testbench: the queue model serves channel %0d as entry %0d", ch, k));

      // Count while the entry's capture runs
      wait_samples(0, 2000);
      rd(REG_ACQ_STATUS, value);
      check(value[0] && int'(value[18:16]) == reacq_queue.queued(),
            $sformatf("%s: ACQ_STATUS 0x%h during the capture, expected busy with %0d queued", what, value,
                      reacq_queue.queued()));

      wait_cause(IRQ_ACQ_DONE, 2_000_000, what);
      rd(REG_IRQ_STATUS, value);
      check(!value[IRQ_REACQ], $sformatf("%s: IRQ_STATUS 0x%h", what, value));
      wr(REG_IRQ_STATUS, 32'(1) << IRQ_ACQ_DONE);
      acq_wait_record();
      if (acq_got.size() == 0) begin
        fail($sformatf("%s: no record", what));
        return;
      end

      // START is the write index plus 16 when the entry was taken, after the last capture ended
      check(acq_got[0].start >= start_min && acq_got[0].start <= port_index(0) + 16,
            $sformatf("%s: START %0d outside %0d to %0d", what, acq_got[0].start, start_min, port_index(0) + 16));
      r = grd_acq_reacq_queue::serve(acq_regs, e, acq_got[0].start - 16);
      check(acq_model.check(r, 1, r.start - 16) == ACQ_DONE, $sformatf("testbench: the model refuses %s", what));
      hit = acq_model.lookup(r);
      acq_expect(r, lgen[0].code, hit, what, res);
      if (res == null) return;
      acq_check_record(r, res, what, started, words);
      if (!started) begin
        fail($sformatf("%s: no START accepted", what));
        continue;
      end
      runners[ch].add_cmd(words, to_chan_cfg(cfgs[ch]));
      cmds.running[ch] = 1;
      start_min = r.start + acq_model.capture_span(r) + 16;
    end

    // The handed-off channels run on without further requests
    wait_samples(0, 30_000);
    check_all_records();
    for (int k = 0; k < 5; k++) begin
      rd(ch_reg(QUEUE_CHANNELS[k], REG_CH_STATE), value);
      check(value[0] == runners[QUEUE_CHANNELS[k]].running, $sformatf("channel %0d CH_STATE 0x%h, the model running %0d",
                                                                QUEUE_CHANNELS[k], value,
                                                                runners[QUEUE_CHANNELS[k]].running));
    end
    rd(REG_IRQ_STATUS, value);
    check(!value[IRQ_REACQ] && !value[IRQ_ACQ_DONE], $sformatf("IRQ_STATUS 0x%h at the end", value));
    rd(REG_ACQ_STATUS, value);
    check(!value[0] && value[18:16] == 0, $sformatf("ACQ_STATUS 0x%h at the end", value));
    rd(REG_ACQ_REACQ_DROPS, value);
    check(value == reacq_queue.drops, $sformatf("ACQ_REACQ_DROPS %0d, expected %0d", value, reacq_queue.drops));
    rd(REG_ACQ_RECORDS, value);
    check(value == 1 + ACQ_REACQ_DEPTH, $sformatf("ACQ_RECORDS %0d, expected %0d", value, 1 + ACQ_REACQ_DEPTH));
  endtask

  initial begin
    watchdog_cycles = 10_000_000;
    #1;
    if (!$value$plusargs("CASE=%s", case_name)) begin
      $display("TEST FAILED: no case given, run with +CASE=<name>");
      $fatal(1, "no case");
    end
    if (case_name == "ring_wrap") watchdog_cycles = 20_000_000;
    acq_init();
    case (case_name)
      "handoff": case_handoff(0);
      "reacq": case_handoff(1);
      "ring_full": case_ring_full();
      "port_reset": case_port_reset();
      "timing": case_timing();
      "ring_wrap": case_ring_wrap();
      "reacq_queue": case_reacq_queue();
      default: fail($sformatf("unknown case '%s'", case_name));
    endcase
    acq_ring_read();
    check(acq_got.size() == 0, $sformatf("%0d acquisition records nobody expected", acq_got.size()));
    finish_test();
  end
endmodule
