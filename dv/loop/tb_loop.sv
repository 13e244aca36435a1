// Loop engine testbench, every update and record checked against the loop model; +CASE=<name> picks the case
module tb_loop;
  import grd_pkg::*;
  import grd_model_pkg::*;
  import tb_loop_pkg::*;

`ifndef LOOP_ENGINES
  `define LOOP_ENGINES 4
`endif
`ifndef LOOP_CHANNELS
  `define LOOP_CHANNELS 96
`endif

  localparam int NE = `LOOP_ENGINES;
  localparam int NC = `LOOP_CHANNELS;
  localparam int UPDATE_LIMIT = 200;
  localparam int REG_LIMIT = 8;
  // The channel count plus eight, rounded up to a power of two
  localparam int RECORD_FIFO = 1 << $clog2(NC + 8);
  // A record is made within this many cycles of its dump being taken
  localparam longint unsigned HOLD_MARGIN = 400;

  // Clock, reset and the device under test
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  logic      [  NE-1:0] dump_valid = '0;
  logic      [  NE-1:0] dump_ready;
  dump_t     [  NE-1:0] dump_in = '0;
  logic                 upd_valid;
  loop_upd_t            upd;
  logic                 reacq_valid;
  logic      [CH_W-1:0] reacq_ch;
  logic                 rec_valid;
  logic                 rec_ready = 1'b1;
  dump_rec_t            rec;
  logic                 rec_drop;
  logic                 done_valid;
  dump_rec_t            done_rec;
  reg_req_t             reg_req = '0;
  reg_rsp_t             reg_rsp;

  grd_loop #(
      .NUM_ENGINES (NE),
      .NUM_CHANNELS(NC)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_dump_valid (dump_valid),
      .o_dump_ready (dump_ready),
      .i_dump       (dump_in),
      .o_upd_valid  (upd_valid),
      .o_upd        (upd),
      .o_reacq_valid(reacq_valid),
      .o_reacq_ch   (reacq_ch),
      .o_reacq      (),
      .o_rec_valid  (rec_valid),
      .i_rec_ready  (rec_ready),
      .o_rec        (rec),
      .o_rec_drop   (rec_drop),
      .o_done_valid (done_valid),
      .o_done_rec   (done_rec),
      .i_reg_req    (reg_req),
      .o_reg_rsp    (reg_rsp)
  );

  // Testbench state
  string           case_name;
  longint unsigned seed;
  grd_chan_rng     rng;
  grd_loop_model   model;
  loop_knobs       knobs;
  loop_chan        chans                   [NC];

  longint unsigned cycle = 0;
  longint unsigned watchdog = 2_000_000;
  int unsigned     errors = 0;
  int unsigned     max_errors = 20;
  // Optional log of every dump and model result, for dv/loop/model_check.py
  int              log_fd = 0;

  // Stimulus controls, changed by the case
  bit              stim_on = 0;
  int              offer_pct = 100;
  int              ready_pct = 100;
  bit              hold_not_ready = 0;
  bit              force_first             [NC];

  // Per engine: the dump on offer
  bit              presenting              [NE];
  dump_t           presented               [NE];
  int              others_taken            [NE];

  // Per channel: dump on offer or in the loop engine, and the update it should get
  bit              busy                    [NC];
  bit              in_flight               [NC];
  loop_upd_t       exp_upd                 [NC];
  longint unsigned take_cycle              [NC];
  bit              have_last               [NC];
  loop_upd_t       last_upd                [NC];

  // Records in the order the dumps were taken, with the cycle each dump was taken
  dump_rec_t       exp_rec                 [ $];
  longint unsigned exp_rec_take            [ $];
  int unsigned     drops_seen = 0;
  int unsigned     reacq_seen = 0;
  int unsigned     drops_found = 0;
  int unsigned     after_hold = 0;
  longint unsigned hold_release = 0;
  longint unsigned hold_start = 0;

  // Figures
  int unsigned     dumps_taken = 0;
  int unsigned     updates_seen = 0;
  int unsigned     records_seen = 0;
  longint unsigned last_take = 0;
  bit              gap_valid = 0;
  longint unsigned min_gap = 64'hFFFF_FFFF;
  longint unsigned max_latency = 0;
  int unsigned     latency_checked = 0;
  longint unsigned gap_hist                [ 4];
  int unsigned     reset_cycles = 0;

  // Record handshake held from the last cycle
  bit              rec_held = 0;
  dump_rec_t       rec_last;

  // Raised once the bench has handled a clock edge; tasks wait on it, not on the edge
  event            bench_done;

  // Register responses not yet claimed by a request
  longint unsigned rsp_cycle               [ $];
  reg_rsp_t        rsp_data                [ $];
  int unsigned     reg_outstanding = 0;

  function automatic void fail(string msg);
    errors++;
    $display("[cycle %0d] ERROR: %s", cycle, msg);
    if (errors >= max_errors) begin
      $display("TEST FAILED (%0d errors, stopping)", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void check(bit ok, string msg);
    if (!ok) fail(msg);
  endfunction

  function automatic void note(string msg);
    $display("[cycle %0d] %s", cycle, msg);
  endfunction

  // Comparisons. An update's rates, steps and spacing count only with their enables.
  function automatic string upd_diff(loop_upd_t got, loop_upd_t exp);
    string s;
    s = "";
    if (got.ch != exp.ch || got.cfg_ver != exp.cfg_ver)
      s = {s, $sformatf(" ch,ver %0d,%0d/%0d,%0d", got.ch, got.cfg_ver, exp.ch, exp.cfg_ver)};
    if (got.rate_en != exp.rate_en)
      s = {s, $sformatf(" rate_en %0d/%0d", got.rate_en, exp.rate_en)};
    if (exp.rate_en && (got.carr_rate_loop != exp.carr_rate_loop || got.code_rate_loop != exp.code_rate_loop ||
                        got.sc_rate_loop != exp.sc_rate_loop))
      s = {
        s,
        $sformatf(
            " rates %h,%h,%h/%h,%h,%h",
            got.carr_rate_loop,
            got.code_rate_loop,
            got.sc_rate_loop,
            exp.carr_rate_loop,
            exp.code_rate_loop,
            exp.sc_rate_loop
        )
      };
    if (got.step_en != exp.step_en)
      s = {s, $sformatf(" step_en %0d/%0d", got.step_en, exp.step_en)};
    if (exp.step_en && (got.carr_step != exp.carr_step || got.code_step != exp.code_step || got.sc_step != exp.sc_step))
      s = {
        s,
        $sformatf(
            " steps %h,%h,%h/%h,%h,%h",
            got.carr_step,
            got.code_step,
            got.sc_step,
            exp.carr_step,
            exp.code_step,
            exp.sc_step
        )
      };
    if (got.spacing_en != exp.spacing_en)
      s = {s, $sformatf(" spacing_en %0d/%0d", got.spacing_en, exp.spacing_en)};
    if (exp.spacing_en && got.spacing != exp.spacing)
      s = {s, $sformatf(" spacing %0d/%0d", got.spacing, exp.spacing)};
    if (got.stop != exp.stop) s = {s, $sformatf(" stop %0d/%0d", got.stop, exp.stop)};
    return s;
  endfunction

  // The record's dump is the engine's dump with both loop words filled in
  function automatic string rec_diff(dump_rec_t got, dump_rec_t exp);
    string s;
    s = "";
    if (got.dump.loop_word0 != exp.dump.loop_word0 || got.dump.loop_word1 != exp.dump.loop_word1)
      s = $sformatf(
          " loop words %h,%h/%h,%h",
          got.dump.loop_word0,
          got.dump.loop_word1,
          exp.dump.loop_word0,
          exp.dump.loop_word1
      );
    if (got.dump != exp.dump && s == "")
      s = $sformatf(" dump fields differ (channel %0d index %0d)", got.dump.ch, got.dump.index);
    return {s, grd_dump_rec::loop_diff(got.loop, exp.loop)};
  endfunction

  // Events of one cycle

  task automatic on_take(int e);
    dump_t d;
    loop_upd_t u;
    loop_out_t lo;
    int ch;
    d = presented[e];
    ch = d.ch;
    presenting[e] = 0;
    check(in_flight[ch] == 0, $sformatf("testbench: channel %0d offered with a dump in flight", ch
          ));
    model.process(d, u, lo);
    if (log_fd != 0) log_take(d, u, lo);
    check(!model.unknown_state, $sformatf("testbench: channel %0d without FIRST since reset", ch));
    exp_upd[ch] = u;
    in_flight[ch] = 1;
    take_cycle[ch] = cycle;
    exp_rec.push_back(grd_loop_model::record(d, lo, model.last_word0));
    exp_rec_take.push_back(cycle);
    if (gap_valid) begin
      longint unsigned gap;
      gap = cycle - last_take;
      if (gap < min_gap) min_gap = gap;
      check(gap >= LOOP_DUMP_INTERVAL, $sformatf("dump taken %0d cycles after the one before", gap
            ));
      if (gap <= 16) gap_hist[0]++;
      else if (gap <= 17) gap_hist[1]++;
      else if (gap <= 32) gap_hist[2]++;
      else gap_hist[3]++;
    end
    last_take = cycle;
    gap_valid = 1;
    dumps_taken++;
    // Round robin: an engine that keeps offering waits for at most one take of each other engine
    for (int f = 0; f < NE; f++) begin
      if (f == e || !presenting[f]) continue;
      others_taken[f]++;
      check(others_taken[f] <= NE, $sformatf(
            "engine %0d offered through %0d takes of other engines", f, others_taken[f]));
    end
    others_taken[e] = 0;
  endtask

  function automatic void log_take(dump_t d, loop_upd_t u, loop_out_t lo);
    string taps;
    string ofs;
    string mags;
    taps = "";
    ofs  = "";
    mags = "";
    for (int j = 0; j < TAPS; j++) begin
      taps = {taps, $sformatf(" %0d %0d", $signed(d.taps[j][0]), $signed(d.taps[j][1]))};
      ofs  = {ofs, $sformatf(" %0d", $signed(d.tap_code_ofs[j]))};
      mags = {mags, $sformatf(" %0d", lo.mag[j])};
    end
    $fdisplay(log_fd, "D %0d %0d %0d %0d %0d %0d %h %h %h %h %0d %0d %0d %h %h %0d %0d%s%s", d.ch,
              d.flags[DFLAG_FIRST], d.track, d.ctrl, d.cfg_ver, d.boc_ratio, d.loop_cfg[0],
              d.loop_cfg[1], {2'b00, d.code_chip, d.code_phase}, {d.sc_count, d.sc_phase}, d.epoch,
              d.code_len, d.flags[DFLAG_COMMIT], d.loop_cfg[2], d.loop_cfg[3],
              d.flags[DFLAG_SHORT], d.ovl_idx, taps, ofs);
    $fdisplay(log_fd, "U %0d %0d %h %h %h %h %h %h %0d %0d %0d", u.rate_en, u.step_en,
              u.carr_rate_loop, u.code_rate_loop, u.sc_rate_loop, u.carr_step, u.code_step,
              u.sc_step, u.spacing_en, u.spacing, u.stop);
    $fdisplay(
        log_fd,
        "L %h %0d %0d %0d %0d %h %h %h %h %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %h %0d %h %h%s",
        lo.range, $signed(lo.disc_code), $signed(lo.disc_sc), $signed(lo.disc_pll),
        $signed(lo.disc_fll), lo.carr_rate_loop, lo.code_rate_loop, lo.sc_rate_loop, lo.angle,
        $signed(lo.sc_diff), $signed(lo.sc_diff_filt), lo.bj_early, lo.bj_late, lo.fll_count,
        lo.fll_mode, lo.jump, lo.correction, lo.spacing_en, lo.vector, lo.spacing, lo.spacing_filt,
        lo.prescale, lo.code_step, lo.sc_step, mags);
    $fdisplay(log_fd, "K %h %h", model.last_word0, lo.lock_beat);
  endfunction

  task automatic on_update(loop_upd_t u);
    int ch;
    string s;
    ch = u.ch;
    updates_seen++;
    if ($isunknown(u)) fail($sformatf("update with unknown bits for channel %0d", ch));
    if (ch >= NC || !in_flight[ch]) begin
      fail($sformatf("update for channel %0d, which has no dump in the loop engine", ch));
      return;
    end
    s = upd_diff(u, exp_upd[ch]);
    if (s != "") fail($sformatf("channel %0d update (got/expected):%s", ch, s));
    begin
      longint unsigned latency;
      latency = cycle - take_cycle[ch];
      latency_checked++;
      if (latency > max_latency) max_latency = latency;
      check(latency <= UPDATE_LIMIT, $sformatf(
            "channel %0d update %0d cycles after its dump was taken", ch, latency));
    end
    in_flight[ch] = 0;
    busy[ch] = 0;
    have_last[ch] = 1;
    last_upd[ch] = u;
  endtask

  // A record that found the record FIFO full is missing from the stream: the records that do
  // arrive are those of the dumps taken, in that order, with gaps of dropped records only
  task automatic on_record(dump_rec_t r);
    dump_rec_t e;
    string s;
    int skipped;
    records_seen++;
    if ($isunknown(r)) fail("record with unknown bits");
    skipped = 0;
    while (exp_rec.size() != 0 && (exp_rec[0].dump.ch != r.dump.ch || exp_rec[0].dump.index != r.dump.index)) begin
      void'(exp_rec.pop_front());
      void'(exp_rec_take.pop_front());
      skipped++;
    end
    if (exp_rec.size() == 0) begin
      fail($sformatf(
           "record for channel %0d index %0d matches no dump outstanding", r.dump.ch, r.dump.index
           ));
      return;
    end
    drops_found += skipped;
    check(drops_found <= drops_seen, $sformatf(
          "%0d records missing before channel %0d index %0d, %0d drops signalled",
          drops_found,
          r.dump.ch,
          r.dump.index,
          drops_seen
          ));
    if (hold_release != 0 && exp_rec_take[0] >= hold_start && exp_rec_take[0] + HOLD_MARGIN < hold_release)
      after_hold++;
    e = exp_rec.pop_front();
    void'(exp_rec_take.pop_front());
    s = rec_diff(r, e);
    if (s != "")
      fail($sformatf(
           "record %0d, channel %0d index %0d (got/expected):%s",
           records_seen - 1,
           e.dump.ch,
           e.dump.index,
           s
           ));
  endtask

  // Offer the next dump of a free channel of engine e
  task automatic offer(int e);
    int candidates[$];
    int pick;
    int ch;
    bit restart;
    for (int c = e; c < NC; c += NE) if (!busy[c]) candidates.push_back(c);
    if (candidates.size() == 0) return;
    pick = int'(rng.range(0, candidates.size() - 1));
    ch = candidates[pick];
    restart = force_first[ch] || rng.chance(knobs.pct_restart);
    presented[e] = chans[ch].next(rng, knobs, restart, have_last[ch], last_upd[ch]);
    force_first[ch] = 0;
    if (presented[e].flags[DFLAG_FIRST]) have_last[ch] = 0;
    presenting[e] = 1;
    others_taken[e] = 0;
    busy[ch] = 1;
  endtask

  // Everything in flight is lost in a reset; the next dump of every channel is FIRST
  task automatic forget_traffic();
    foreach (presenting[e]) presenting[e] = 0;
    foreach (busy[c]) begin
      busy[c] = 0;
      in_flight[c] = 0;
      have_last[c] = 0;
      force_first[c] = 1;
    end
    exp_rec.delete();
    exp_rec_take.delete();
    drops_seen  = 0;
    drops_found = 0;
    gap_valid   = 0;
    if (log_fd != 0) $fdisplay(log_fd, "R");
    rec_held = 0;
    rsp_cycle.delete();
    rsp_data.delete();
    model.reset();
  endtask

  always @(posedge clk) begin : bench
    int takes;
    cycle++;
    if (cycle >= watchdog) begin
      $display("TEST FAILED: cycle watchdog at %0d", cycle);
      $fatal(1, "watchdog");
    end

    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles > 1) begin
        check(dump_ready === '0, $sformatf("o_dump_ready %b during reset", dump_ready));
        check(
            upd_valid === 1'b0 && rec_valid === 1'b0 && rec_drop === 1'b0 && reacq_valid === 1'b0 &&
              reg_rsp.valid === 1'b0,
            "update, record, drop, reacquisition or register response valid during reset");
      end
    end else begin
      reset_cycles = 0;

      // Dumps taken
      takes = 0;
      for (int e = 0; e < NE; e++) begin
        if (dump_valid[e] && dump_ready[e] === 1'b1) begin
          takes++;
          on_take(e);
        end
      end
      check(takes <= 1, $sformatf("%0d dumps taken in one cycle", takes));
      if ($isunknown(dump_ready)) fail("o_dump_ready unknown out of reset");

      // Updates with their reacquisition requests, records and register responses
      if (upd_valid === 1'b1) on_update(upd);
      else if (upd_valid !== 1'b0) fail("o_upd_valid unknown");
      if (reacq_valid === 1'b1) reacq_seen++;
      check(
          reacq_valid === (upd_valid === 1'b1 && upd.stop === 1'b1) &&
            (reacq_valid !== 1'b1 || reacq_ch === upd.ch),
          $sformatf(
          "reacquisition request %b for channel %0d with update valid %b, stop %b, channel %0d",
          reacq_valid,
          reacq_ch,
          upd_valid,
          upd.stop,
          upd.ch
          ));
      if (rec_held) begin
        check(rec_valid === 1'b1 && rec == rec_last,
              "record withdrawn or changed before it was taken");
      end
      if (rec_drop === 1'b1) drops_seen++;
      else if (rec_drop !== 1'b0) fail("o_rec_drop unknown");
      if (rec_valid === 1'b1 && rec_ready) on_record(rec);
      else if (rec_valid !== 1'b0 && rec_valid !== 1'b1) fail("o_rec_valid unknown");
      rec_held = rec_valid === 1'b1 && !rec_ready;
      rec_last = rec;
      if (reg_rsp.valid === 1'b1) begin
        if (reg_outstanding == 0) fail("register response without a request");
        else begin
          rsp_cycle.push_back(cycle);
          rsp_data.push_back(reg_rsp);
          reg_outstanding--;
        end
      end else if (reg_rsp.valid !== 1'b0) fail("register response valid unknown");
    end

    // Next cycle's offers and record backpressure
    if (stim_on && rst_n) begin
      for (int e = 0; e < NE; e++) if (!presenting[e] && rng.chance(offer_pct)) offer(e);
    end
    for (int e = 0; e < NE; e++) begin
      dump_valid[e] <= presenting[e];
      dump_in[e] <= presenting[e] ? presented[e] : junk_dump();
    end
    rec_ready <= !hold_not_ready && rng.chance(ready_pct);
    ->bench_done;
  end

  // Data on an idle dump port, which the loop engine must not use
  function automatic dump_t junk_dump();
    dump_t d;
    d = '0;
    d.index = rng.next();
    d.ch = CH_W'(rng.next());
    d.flags = 8'(rng.next());
    d.track = track_mode_e'(rng.range(0, 2));
    for (int j = 0; j < TAPS; j++) begin
      d.taps[j][0] = 24'(rng.next());
      d.taps[j][1] = 24'(rng.next());
    end
    d.loop_cfg[0] = 32'(rng.next());
    return d;
  endfunction

  // Register port: one request at a time, exactly one response within REG_LIMIT cycles
  task automatic reg_access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                            output bit [31:0] rdata);
    longint unsigned issued;
    @(bench_done);
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    reg_outstanding++;
    issued = cycle + 1;
    @(bench_done);
    reg_req <= '0;
    while (rsp_cycle.size() == 0 && cycle < issued + REG_LIMIT) @(bench_done);
    if (rsp_cycle.size() == 0) begin
      fail($sformatf("no register response within %0d cycles (addr 0x%h)", REG_LIMIT, addr));
      reg_outstanding = 0;
      rdata = '0;
      return;
    end
    check(!rsp_data[0].error, $sformatf(
          "register %s of 0x%h answered an error", write ? "write" : "read", addr));
    rdata = rsp_data[0].rdata;
    void'(rsp_cycle.pop_front());
    void'(rsp_data.pop_front());
  endtask

  task automatic reg_write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] unused;
    reg_access(1'b1, addr, data, unused);
    model.reg_write(addr, data);
    if (log_fd != 0) $fdisplay(log_fd, "P %0d %h", addr - LOOP_REG_BASE, data);
  endtask

  task automatic reg_read_check(bit [11:0] addr);
    bit [31:0] data;
    reg_access(1'b0, addr, 0, data);
    check(data == model.reg_read(addr), $sformatf(
          "profile word 0x%h reads 0x%h, expected 0x%h", addr, data, model.reg_read(addr)));
  endtask

  task automatic write_profile(int k, bit [31:0] words[LOOP_PROFILE_WORDS]);
    for (int w = 0; w < LOOP_PROFILE_WORDS; w++)
      reg_write(LOOP_REG_BASE + 12'(k * LOOP_PROFILE_WORDS + w), words[w]);
  endtask

  task automatic check_profiles();
    for (int a = 0; a < LOOP_REG_WORDS; a++) reg_read_check(LOOP_REG_BASE + 12'(a));
  endtask

  task automatic random_profiles(int phasor_pct);
    bit [31:0] words[LOOP_PROFILE_WORDS];
    for (int k = 0; k < LOOP_PROFILES; k++) begin
      if (rng.chance(phasor_pct)) phasor_profile(rng, words);
      else random_profile(rng, words);
      write_profile(k, words);
    end
  endtask

  // Run until count more dumps have been taken
  task automatic run_dumps(int count, longint unsigned limit = 400_000);
    int unsigned target;
    longint unsigned start;
    target  = dumps_taken + count;
    start   = cycle;
    stim_on = 1;
    while (dumps_taken < target) begin
      @(bench_done);
      if (cycle > start + limit) begin
        fail($sformatf(
             "only %0d of %0d dumps taken in %0d cycles",
             dumps_taken - (target - count),
             count,
             limit
             ));
        break;
      end
    end
    stim_on = 0;
  endtask

  // Stop offering and wait for every update and every record that was not dropped
  task automatic drain(longint unsigned limit = 20_000);
    longint unsigned start;
    bit pending;
    int stuck;
    stim_on = 0;
    hold_not_ready = 0;
    ready_pct = 100;
    start = cycle;
    do begin
      @(bench_done);
      pending = exp_rec.size() > drops_seen - drops_found;
      foreach (in_flight[c]) if (in_flight[c]) pending = 1;
      foreach (presenting[e]) if (presenting[e]) pending = 1;
    end while (pending && cycle < start + limit);
    repeat (50) @(bench_done);
    stuck = 0;
    foreach (in_flight[c]) if (in_flight[c]) stuck++;
    check(stuck == 0, $sformatf("drain: %0d updates missing after %0d cycles", stuck, limit));
    // Whatever is still expected now must have been dropped
    check(exp_rec.size() == drops_seen - drops_found, $sformatf(
          "drain: %0d records missing, %0d drops signalled and not yet matched",
          exp_rec.size(),
          drops_seen - drops_found
          ));
    drops_found += exp_rec.size();
    exp_rec.delete();
    exp_rec_take.delete();
    repeat (20) @(bench_done);
  endtask

  task automatic do_reset(int cycles);
    @(bench_done);
    stim_on = 0;
    rst_n <= 1'b0;
    @(bench_done);
    forget_traffic();
    reg_outstanding = 0;
    repeat (cycles) @(bench_done);
  endtask

  // Reset released with a register write and a FIRST dump on every engine in the first cycle.
  // The written word lies in a profile that those dumps do not select.
  task automatic release_with_traffic();
    bit [31:0] data;
    bit [11:0] addr;
    int written;
    bit [7:0] saved;
    written = int'(rng.range(0, LOOP_PROFILES - 1));
    addr = LOOP_REG_BASE +
        12'(written * LOOP_PROFILE_WORDS + int'(rng.range(0, LOOP_PROFILE_WORDS - 1)));
    data = 32'(rng.next());
    saved = knobs.profiles;
    knobs.profiles = ~(8'd1 << written);
    for (int e = 0; e < NE; e++) offer(e);
    knobs.profiles = saved;
    @(bench_done);
    reg_req <= '{valid: 1'b1, write: 1'b1, addr: addr, wdata: data};
    reg_outstanding++;
    rst_n <= 1'b1;
    @(bench_done);
    reg_req <= '0;
    model.reg_write(addr, data);
    if (log_fd != 0) $fdisplay(log_fd, "P %0d %h", addr - LOOP_REG_BASE, data);
    note($sformatf(
         "reset released with a write of 0x%h to 0x%h and a dump on each engine", data, addr));
    while (rsp_cycle.size() == 0 && reg_outstanding != 0) @(bench_done);
    if (rsp_cycle.size() != 0) begin
      check(!rsp_data[0].error, "first-cycle register write answered an error");
      void'(rsp_cycle.pop_front());
      void'(rsp_data.pop_front());
    end
    reg_read_check(addr);
    drain();
  endtask

  // Cover points the case must reach
  function automatic void require(string name, int unsigned at_least = 1);
    int unsigned n;
    n = model.hits.exists(name) ? model.hits[name] : 0;
    check(n >= at_least, $sformatf(
          "testbench: %s reached %0d times, the case needs %0d", name, n, at_least));
  endfunction

  // Cases

  task automatic case_random(int phases, int per_phase);
    foreach (chans[c]) chans[c].first_style = c % STYLES;
    random_profiles(30);
    check_profiles();
    for (int p = 0; p < phases; p++) begin
      offer_pct = int'(rng.range(10, 100));
      case (rng.range(
          0, 3
      ))
        0: ready_pct = 100;
        1: ready_pct = 85;
        2: ready_pct = 40;
        default: ready_pct = 5;
      endcase
      run_dumps(per_phase);
      if (rng.chance(50)) begin
        bit [31:0] words[LOOP_PROFILE_WORDS];
        int k;
        drain();
        k = int'(rng.range(0, LOOP_PROFILES - 1));
        random_profile(rng, words);
        write_profile(k, words);
        reg_read_check(LOOP_REG_BASE + 12'(k * LOOP_PROFILE_WORDS));
      end
    end
    drain();
    check_profiles();
  endtask

  // One tap style, tracking mode and option set at a time
  task automatic case_directed();
    random_profiles(20);
    for (int s = 0; s < STYLES; s++) begin
      foreach (knobs.style_weight[k]) knobs.style_weight[k] = (k == s) ? 1 : 0;
      for (int t = 0; t < 3; t++) begin
        foreach (knobs.track_weight[k]) knobs.track_weight[k] = (k == t) ? 1 : 0;
        for (int o = 0; o < 2; o++) begin
          foreach (knobs.pct_opts[k]) knobs.pct_opts[k] = o * 100;
          foreach (force_first[c]) force_first[c] = 1;
          offer_pct = 60;
          ready_pct = 90;
          run_dumps((NC < 64) ? 150 : NC + 3 * NE * 8);
        end
      end
    end

    // Difference filter driven to its limits: the largest ALPHA and deltas of many sub-chips
    drain();
    for (int k = 0; k < LOOP_PROFILES; k++)
      reg_write(LOOP_REG_BASE + 12'(k * LOOP_PROFILE_WORDS + LP_DE), 32'h0400_FFFF);
    foreach (knobs.style_weight[k]) knobs.style_weight[k] = 1;
    knobs.track_weight  = '{0, 1, 0};
    knobs.pct_big_delta = 100;
    foreach (knobs.pct_opts[k]) knobs.pct_opts[k] = 50;
    knobs.pct_opts[6] = 0;
    run_dumps(4 * NC);
    drain();
  endtask

  task automatic case_fll();
    bit [31:0] words[LOOP_PROFILE_WORDS];
    for (int k = 0; k < LOOP_PROFILES; k++) begin
      phasor_profile(rng, words);
      write_profile(k, words);
    end
    check_profiles();
    foreach (knobs.style_weight[k]) knobs.style_weight[k] = (k == TAPS_PHASOR) ? 1 : 0;
    knobs.pct_opts[0] = 100;
    knobs.pct_restart = 0;
    knobs.pct_track_switch = 2;
    knobs.pct_ctrl_switch = 0;
    knobs.pct_loop_change = 0;
    knobs.pct_odd_offsets = 0;
    knobs.ctrl_weight = '{3, 0, 1};
    foreach (chans[c]) chans[c].noise_frac = 0.002;
    offer_pct = 50;
    run_dumps(50 * NC);
    drain();
    begin
      int pulled;
      pulled = 0;
      foreach (chans[c]) begin
        real residual;
        residual = chans[c].freq -
            real'($signed(last_upd[c].carr_rate_loop)) * 4096.0 / 281474976710656.0;
        if (chans[c].ctrl != CTRL_VECTOR && residual < 0.01 && residual > -0.01) pulled++;
      end
      note(
          $sformatf(
          "%0d of %0d channels left with a residual frequency under 0.01 cycle per dump", pulled, NC
          ));
    end
  endtask

  // Lock supervisor: C/N0 and lock indicators on phasor signals with data bits, false locks of the
  // double estimator with their re-jumps and stops, channels without a signal losing lock
  task automatic case_lock();
    bit [31:0] words[LOOP_PROFILE_WORDS];
    for (int k = 0; k < LOOP_PROFILES; k++) begin
      phasor_profile(rng, words);
      write_profile(k, words);
    end
    check_profiles();
    knobs.lock_words = 1;
    knobs.pct_side_peak = 40;
    knobs.pct_no_signal = 15;
    knobs.style_weight = '{1, 6, 0, 0, 0, 0};
    knobs.track_weight = '{1, 3, 1};
    knobs.ctrl_weight = '{3, 1, 1};
    knobs.pct_opts[0] = 100;
    knobs.pct_restart = 1;
    knobs.pct_track_switch = 1;
    knobs.pct_ctrl_switch = 0;
    knobs.pct_loop_change = 0;
    knobs.pct_odd_offsets = 0;
    foreach (chans[c]) chans[c].noise_frac = 0.01;
    offer_pct = 60;
    run_dumps(40 * NC);
    drain();
    check_lock_status();
  endtask

  // LOCK_STATUS (0x0C00 + 4 c) and LOCK_SYNC (0x0E00 + 4 c) hold the lock supervisor's results of
  // each channel's last dump; channels past NUM_CHANNELS read 0
  task automatic check_lock_status();
    for (int c = 0; c < 128; c++) begin
      bit [31:0] data;
      reg_access(1'b0, 12'h300 + 12'(c), 0, data);
      check(data == ((c < NC) ? model.lock_status[c] : 32'h0), $sformatf(
            "LOCK_STATUS of channel %0d reads 0x%h, expected 0x%h", c, data,
            (c < NC) ? model.lock_status[c] : 32'h0));
      reg_access(1'b0, 12'h380 + 12'(c), 0, data);
      check(data == ((c < NC) ? model.lock_sync[c] : 32'h0), $sformatf(
            "LOCK_SYNC of channel %0d reads 0x%h, expected 0x%h", c, data,
            (c < NC) ? model.lock_sync[c] : 32'h0));
    end
  endtask

  // Every profile word written with random bits inside and outside its fields and read back, and
  // LOCK_STATUS and LOCK_SYNC read as zero after reset and left alone by writes
  task automatic case_regs();
    for (int pass = 0; pass < 4; pass++) begin
      for (int a = 0; a < LOOP_REG_WORDS; a++) reg_write(LOOP_REG_BASE + 12'(a), 32'(rng.next()));
      check_profiles();
    end
    check_lock_status();
    for (int c = 0; c < NC; c++) begin
      bit [31:0] unused;
      reg_access(1'b1, 12'h300 + 12'(c), 32'(rng.next()), unused);
      reg_access(1'b1, 12'h380 + 12'(c), 32'(rng.next()), unused);
    end
    check_lock_status();
  endtask

  // Every engine offering all the time with the record path free
  task automatic case_rate();
    random_profiles(50);
    offer_pct = 100;
    ready_pct = 100;
    knobs.pct_restart = 1;
    min_gap = 64'hFFFF_FFFF;
    foreach (gap_hist[k]) gap_hist[k] = 0;
    gap_valid = 0;
    run_dumps(20 * NC);
    check(gap_hist[1] + gap_hist[2] + gap_hist[3] == 0, $sformatf(
          "with dumps always waiting, %0d gaps of 17, %0d up to 32 and %0d longer between takes",
          gap_hist[1],
          gap_hist[2],
          gap_hist[3]
          ));
    drain();
  endtask

  // Long stretches with the record path blocked: dumps are still taken one every 16 cycles and
  // updated, the record FIFO fills, and every later record is dropped and signalled
  task automatic case_backpressure();
    random_profiles(30);
    for (int k = 0; k < 6; k++) begin
      int taken_in_hold;
      offer_pct = 100;
      ready_pct = 100;
      run_dumps(2 * NE);
      drain();
      foreach (gap_hist[g]) gap_hist[g] = 0;
      gap_valid = 0;
      after_hold = 0;
      taken_in_hold = dumps_taken;
      stim_on = 1;
      hold_not_ready = 1;
      @(bench_done);
      hold_start = cycle;
      // Long enough to fill the FIFO with dumps one every 16 cycles, and then some
      repeat (int'(rng.range(16 * RECORD_FIFO + 600, 16 * RECORD_FIFO + 3000))) @(bench_done);
      hold_release = cycle;
      hold_not_ready = 0;
      taken_in_hold = dumps_taken - taken_in_hold;
      stim_on = 0;
      drain();
      note($sformatf(
           "hold of %0d cycles: %0d dumps taken, %0d of their records delivered afterwards",
           hold_release - hold_start,
           taken_in_hold,
           after_hold
           ));
      check(gap_hist[1] + gap_hist[2] + gap_hist[3] == 0, $sformatf(
            "with the record path blocked and dumps waiting, %0d gaps longer than 16 cycles between takes",
            gap_hist[1] + gap_hist[2] + gap_hist[3]
            ));
      check(after_hold == RECORD_FIFO, $sformatf(
            "%0d records of dumps taken well inside the hold survived it, the record FIFO holds %0d",
            after_hold,
            RECORD_FIFO
            ));
      hold_release = 0;
      // Then random backpressure
      ready_pct = int'(rng.range(5, 100));
      offer_pct = int'(rng.range(20, 100));
      run_dumps(NC / 2);
    end
    drain(100_000);
    check(drops_seen > 0, "testbench: no record was dropped");
  endtask

  task automatic case_reset();
    random_profiles(30);
    for (int k = 0; k < 4; k++) begin
      offer_pct = int'(rng.range(30, 100));
      ready_pct = int'(rng.range(40, 100));
      run_dumps(int'(rng.range(20, 3 * NC)));
      stim_on = 1;
      repeat (int'(rng.range(0, 40))) @(bench_done);
      do_reset(int'(rng.range(2, 30)));
      release_with_traffic();
      random_profiles(30);
      check_profiles();
    end
    offer_pct = 80;
    ready_pct = 90;
    run_dumps(2 * NC);
    drain();
  endtask

  initial begin
    int value;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "random";
    if (!$value$plusargs("seed=%d", value)) value = 1;
    seed = 64'(value);
    if ($value$plusargs("MAX_ERRORS=%d", value)) max_errors = value;
    begin
      string path;
      if ($value$plusargs("MODEL_LOG=%s", path)) log_fd = $fopen(path, "w");
    end
    rng   = new(seed ^ 64'h4C4F_4F50);
    model = new(NC);
    knobs = new();
    foreach (chans[c]) chans[c] = new(c);
    foreach (force_first[c]) force_first[c] = 1;
    forget_traffic();
    note($sformatf(
         "loop engine testbench: case %s, %0d engines, %0d channels, seed %0d",
         case_name,
         NE,
         NC,
         seed
         ));

    repeat (10) @(bench_done);
    rst_n <= 1'b1;
    repeat (3) @(bench_done);

    case (case_name)
      "random": begin
        case_random(12, (NC < 64) ? 200 : 3 * NC);
        require("handover", (NC + 23) / 24);
        require("jump_early");
        require("jump_late");
        require("correction", 5);
        require("spacing_narrow");
        require("spacing_wide");
        require("prescale", 20);
        require("sat_16");
        require("sat_48");
        require("div_clamp");
        require("div_zero");
        require("track_1_to_2");
        require("track_2_to_1");
        require("track_0_to_1");
      end
      "directed": begin
        case_directed();
        require("div_zero", NC / 10);
        require("sat_16", NC / 10);
        require("sat_48", NC / 20);
        require("correction", NC / 20);
        require("jump_early");
        require("spacing_wide");
      end
      "fll": begin
        case_fll();
        require("handover", NC / 2);
      end
      "rate": case_rate();
      "regs": case_regs();
      "lock": begin
        case_lock();
        require("lock_code", NC);
        require("lock_phase", NC);
        require("lock_suspect");
        require("lock_rejump_de");
        require("lock_stop_rejumps");
        require("lock_loss");
        require("lock_bit_sync");
        require("lock_ambiguity_valid");
        check(reacq_seen > 0, "testbench: no reacquisition request");
      end
      "backpressure": case_backpressure();
      "reset": case_reset();
      default: fail($sformatf("unknown case %s", case_name));
    endcase

    note($sformatf(
         "%0d dumps, %0d updates, %0d records; shortest gap %0d cycles; gaps 16: %0d, 17: %0d, to 32: %0d, longer: %0d",
         dumps_taken,
         updates_seen,
         records_seen,
         min_gap,
         gap_hist[0],
         gap_hist[1],
         gap_hist[2],
         gap_hist[3]
         ));
    note($sformatf(
         "update latency: worst %0d cycles over %0d updates (limit %0d)",
         max_latency,
         latency_checked,
         UPDATE_LIMIT
         ));
    note($sformatf(
         "records dropped at the full record FIFO: %0d signalled, %0d missing from the stream",
         drops_seen,
         drops_found
         ));
    note($sformatf("reacquisition requests: %0d", reacq_seen));
    begin
      string names;
      names = "";
      foreach (model.hits[name]) names = {names, $sformatf(" %s=%0d", name, model.hits[name])};
      note({"model corner cases:", names});
    end
    check(dumps_taken > 0 || case_name == "regs", "testbench: no dump was taken");
    if (errors == 0) begin
      $display("TEST PASSED (%0d core cycles)", cycle);
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "test failed");
    end
  end
endmodule
