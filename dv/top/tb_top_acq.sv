// Acquisition at the top: a search hands off to a channel that pulls in and tracks, a full and a
// disabled acquisition ring, a port reset during the capture, and the search time of the build;
// +CASE=<name> picks the case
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

  initial begin
    watchdog_cycles = 10_000_000;
    #1;
    if (!$value$plusargs("CASE=%s", case_name)) begin
      $display("TEST FAILED: no case given, run with +CASE=<name>");
      $fatal(1, "no case");
    end
    acq_init();
    case (case_name)
      "handoff": case_handoff(0);
      "reacq": case_handoff(1);
      "ring_full": case_ring_full();
      "port_reset": case_port_reset();
      "timing": case_timing();
      default: fail($sformatf("unknown case '%s'", case_name));
    endcase
    acq_ring_read();
    check(acq_got.size() == 0, $sformatf("%0d acquisition records nobody expected", acq_got.size()));
    finish_test();
  end
endmodule
