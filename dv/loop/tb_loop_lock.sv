// Lock supervisor cases on the loop engine; +CASE=<name> picks the case
package tb_loop_lock_pkg;
  import grd_pkg::*;
  import grd_model_pkg::*;

  localparam real TWO_PI = 6.283185307179586;

  function automatic bit [31:0] lock0_word(int cn0_log2, int pl_log2, int pl_on, int pl_off,
                                           int confirm);
    return {8'(confirm), 8'(pl_off), 8'(pl_on), 4'(pl_log2), 4'(cn0_log2)};
  endfunction

  function automatic bit [31:0] lock1_word(int cl_on, int cl_off, int fl_thr, int rj_limit);
    return {4'h0, 4'(rj_limit), 8'(fl_thr), 8'(cl_off), 8'(cl_on)};
  endfunction

  function automatic bit [31:0] loop2_word(int cn0_ofs, int bit_len, int bit_count, int loss_limit);
    return {8'(loss_limit), 1'b0, 6'(bit_count), 5'(bit_len), 12'(cn0_ofs)};
  endfunction

  function automatic bit [31:0] loop3_word(int fl_ratio, int sym_count);
    return {16'h0, 8'(sym_count), 8'(fl_ratio)};
  endfunction

  // Random balanced overlay code of one period. Every wrong alignment k multiplies the code by
  // its own shift, and that product must change sign at least four times per period, so a wrong
  // alignment shows a sign change away from the symbol edge even where a data bit hides one.
  function automatic void overlay_code(grd_chan_rng rng, int unsigned len, output bit code[]);
    code = new[len];
    for (int tries = 0; tries < 100000; tries++) begin
      int ones;
      bit usable;
      ones = 0;
      for (int k = 0; k < int'(len); k++) code[k] = 0;
      while (ones < int'(len) / 2) begin
        int k;
        k = int'(rng.range(0, len - 1));
        if (!code[k]) begin
          code[k] = 1;
          ones++;
        end
      end
      usable = 1;
      for (int shift = 1; shift < int'(len) && usable; shift++) begin
        int changes;
        changes = 0;
        for (int k = 0; k < int'(len); k++) begin
          bit here;
          bit earlier;
          here = code[k] ^ code[(k+shift)%len];
          earlier = code[(k+len-1)%len] ^ code[(k+len-1+shift)%len];
          if (here != earlier) changes++;
        end
        if (changes < 4) usable = 0;
      end
      // Codes shorter than ten chips are too short for the rule and are taken as drawn
      if (usable || len < 10) return;
    end
    $fatal(1, "testbench: no overlay code of %0d chips meets the shift rule", len);
  endfunction

  // One channel's signal as the correlators would see it, one dump per code epoch
  class lock_stim;
    int unsigned        ch;
    track_mode_e        track;
    ctrl_mode_e         ctrl;
    int unsigned        boc_ratio;
    bit                 boc_cos;
    int unsigned        port;
    int unsigned        code_slot;
    int unsigned        len;
    bit          [31:0] cfg          [   4];
    int                 tap_ofs      [TAPS];
    bit          [ 1:0] cfg_ver;
    bit          [63:0] index;
    bit          [31:0] epoch;
    int unsigned        ovl_len;
    bit                 first_next;
    // Prompt amplitude, noise per component, carrier phase and its jitter (cycles)
    real                amp;
    real                noise;
    real                phase;
    real                jitter;
    // Data bits of bit_len epochs, each starting at an epoch congruent to bit_res
    int unsigned        bit_len;
    int unsigned        bit_res;
    longint             bit_seed;
    // Levels of taps 1 to 6 relative to the prompt
    real                level        [TAPS];
    // Subcarrier offset from R C_ext in sub-chips (TRACK_DE only)
    real                sc_offset;
    int                 pct_short;
    int                 pct_commit;
    int                 pct_skip;
    // Dumps that carry a host code step, drawn from a generator of their own
    int                 pct_host_step;
    grd_chan_rng        step_rng;
    // Overlay fields of the configuration
    bit                 ovl_en;
    int unsigned        ovl_offset;
    // Symbol search stimulus: the signal carries ovl_code, one chip per epoch from signal epoch
    // 0, and data symbols of one overlay period unless it is a pilot. The channel's overlay
    // index runs on its own and takes the slips of the updates as channel control would.
    bit                 sym_mode;
    bit                 ovl_code     [  ];
    bit                 pilot;
    longint             sym_seed;
    longint             sig_offset;
    int unsigned        ovl_idx;
    bit                 slip_pending;
    int                 pct_flip;
    // Draws of the symbol stimulus, apart from the shared sequence
    grd_chan_rng        sym_rng;
    // Noiseless prompt sign of the last dump
    real                last_sign;

    function new(int unsigned ch);
      this.ch = ch;
      cfg_ver = 0;
      first_next = 1;
      index = 64'h1000 * (ch + 1);
      epoch = 0;
      track = TRACK_CONV;
      ctrl = CTRL_SCALAR;
      boc_ratio = 0;
      boc_cos = 0;
      port = ch % 4;
      code_slot = (3 * ch) % 64;
      len = 1023;
      foreach (cfg[k]) cfg[k] = 0;
      tap_ofs = '{0, 128, -128, 32, -32, 256, -256, 640};
      ovl_len = 20;
      amp = 200000.0;
      noise = 2000.0;
      phase = 0.1;
      jitter = 0.0;
      bit_len = 20;
      bit_res = 0;
      bit_seed = 1;
      level = '{1.0, 0.7, 0.7, 0.5, 0.5, 0.2, 0.2, 0.0};
      sc_offset = 0.0;
      pct_short = 0;
      pct_commit = 0;
      pct_skip = 0;
      ovl_en = 0;
      ovl_offset = 0;
      sym_mode = 0;
      pilot = 1;
      sym_seed = 1;
      sig_offset = 0;
      ovl_idx = 0;
      slip_pending = 0;
      pct_flip = 0;
      sym_rng = new(64'(ch) + 1);
    endfunction

    function int unsigned next_index(int unsigned o);
      return (ovl_len == 0) ? 0 : (o + 1) % ovl_len;
    endfunction

    // Sign of the prompt wiped at overlay index o over channel epoch e
    function real wiped(longint e, int unsigned o);
      longint s;
      int unsigned period;
      bit chip;
      bit replica;
      bit [63:0] h;
      real value;
      period = ovl_code.size();
      s = e + sig_offset;
      chip = ovl_code[s%period];
      replica = 0;
      if (ovl_en && ovl_len != 0) replica = ovl_code[(o+ovl_offset)%ovl_len%period];
      value = (chip ^ replica) ? -1.0 : 1.0;
      if (!pilot) begin
        h = (64'(s / period) + 64'(sym_seed)) * 64'h9E37_79B9_7F4A_7C15;
        if (h[40]) value = -value;
      end
      return value;
    endfunction

    // Mean wiped sign over the epochs of one integration. A slip of the last update lands at the
    // pass start inside the first epoch, so part of that epoch is wiped at the old index.
    function real symbol_level(longint from, int unsigned epochs);
      real sum;
      int unsigned o;
      o   = ovl_idx;
      sum = 0.0;
      for (int unsigned k = 0; k < epochs; k++) begin
        real weight;
        weight = 1.0;
        if (k == 0 && slip_pending) begin
          weight = real'(sym_rng.range(100, 900)) / 1000.0;
          sum += weight * wiped(from, o);
          o = next_index(o);
          weight = 1.0 - weight;
        end
        sum += weight * wiped(from + longint'(k), o);
        o = next_index(o);
      end
      ovl_idx = o;
      slip_pending = 0;
      if (sym_rng.chance(pct_flip)) sum = -sum;
      return sum / real'(epochs);
    endfunction

    // Channel control's side of an update: a slip of the current version moves the index
    function void take_update(loop_upd_t u);
      if (u.slip && u.cfg_ver == cfg_ver) slip_pending = 1;
    endfunction

    // Overlay chip the channel wipes the epoch at its current index with, against the signal's
    function bit aligned();
      return ovl_len != 0 &&
          (longint'(ovl_idx) + longint'(ovl_offset)) % ovl_len == (longint'(epoch) + sig_offset) % ovl_len;
    endfunction

    // Data sign of one epoch: a fixed pseudo-random sign per bit
    function real data_sign(longint e);
      longint b;
      bit [63:0] h;
      if (bit_len == 0) return 1.0;
      b = (e - longint'(bit_res) + 64'd1000 * bit_len) / bit_len;
      h = (64'(b) + 64'(bit_seed)) * 64'h9E37_79B9_7F4A_7C15;
      return h[40] ? -1.0 : 1.0;
    endfunction

    static function bit [23:0] comp(real x);
      if (x > 8388607.0) return 24'h7F_FFFF;
      if (x < -8388608.0) return 24'h80_0000;
      return 24'(longint'(x));
    endfunction

    // The dump of the next code epoch; it covers epoch E - 1 and closes at E
    function dump_t next(grd_chan_rng rng);
      dump_t d;
      bit first;
      bit [31:0] from;
      real sign;
      real phi;
      bit [63:0] cext;
      bit [63:0] code;
      bit [63:0] sc;
      int unsigned chip;

      first = first_next;
      first_next = 0;
      if (first) cfg_ver += 2'd1;
      // A START puts the symbol stimulus at epoch 0 and overlay index 0 and drops a pending slip
      if (first && sym_mode) begin
        epoch = 0;
        ovl_idx = 0;
        slip_pending = 0;
      end
      from = epoch;
      epoch += (!first && rng.chance(pct_skip)) ? 32'd2 : 32'd1;
      index += 64'd4092;
      d = '0;
      d.index = index;
      d.epoch = epoch;
      d.ch = CH_W'(ch);
      d.flags[DFLAG_FIRST] = first;
      d.flags[DFLAG_SHORT] = !first && rng.chance(pct_short);
      d.flags[DFLAG_COMMIT] = !first && rng.chance(pct_commit);
      d.flags[DFLAG_HOST_STEP] = !first && pct_host_step != 0 && step_rng.chance(pct_host_step);
      d.cfg_ver = cfg_ver;
      d.track = track;
      d.ctrl = ctrl;

      if (sym_mode) sign = symbol_level(longint'(from), epoch - from);
      else sign = data_sign(longint'(epoch) - 1);
      last_sign = sign;
      phi = phase + jitter * rng.gauss();
      for (int j = 0; j < TAPS; j++) begin
        real a;
        a = amp * level[j] * sign;
        d.taps[j][0] = comp(a * $cos(TWO_PI * phi) + noise * rng.gauss());
        d.taps[j][1] = comp(a * $sin(TWO_PI * phi) + noise * rng.gauss());
      end

      chip = int'(rng.range(0, len - 1));
      code = {2'b00, 14'(chip), 48'(rng.next())};
      cext = {16'(epoch * len + chip), code[47:0]};
      sc   = 64'(boc_ratio) * cext;
      if (track == TRACK_DE) sc += 64'(longint'(sc_offset * 281474976710656.0));
      d.code_chip = code[61:48];
      d.code_phase = code[47:0];
      d.sc_count = sc[63:48];
      d.sc_phase = sc[47:0];
      d.carr_cycles = 32'(rng.next());
      d.carr_phase = 48'(rng.next());
      if (sym_mode) d.ovl_idx = 14'(ovl_idx);
      else d.ovl_idx = (ovl_len != 0) ? 14'(epoch % ovl_len) : 14'(0);
      d.ovl_en = ovl_en;
      d.ovl_len = CODE_LEN_W'(ovl_len);
      d.ovl_offset = OVL_IDX_W'(ovl_offset);
      d.carr_rate = 48'(rng.next());
      d.code_rate = 48'(rng.next());
      for (int k = 0; k < 4; k++) d.loop_cfg[k] = cfg[k];
      d.boc_ratio = BOC_W'(boc_ratio);
      d.boc_cos = boc_cos;
      d.port = PORT_W'(port);
      d.code_slot = CODE_SLOT_W'(code_slot);
      d.code_len = CODE_LEN_W'(len);
      for (int j = 0; j < TAPS; j++) d.tap_code_ofs[j] = TAP_OFS_W'(tap_ofs[j]);
      return d;
    endfunction
  endclass
endpackage

module tb_loop_lock;
  import grd_pkg::*;
  import grd_model_pkg::*;
  import tb_loop_lock_pkg::*;

`ifndef LOOP_ENGINES
  `define LOOP_ENGINES 4
`endif
`ifndef LOOP_CHANNELS
  `define LOOP_CHANNELS 96
`endif

  localparam int NE = `LOOP_ENGINES;
  localparam int NC = `LOOP_CHANNELS;
  localparam int UPDATE_LIMIT = 200;
  localparam bit [11:0] LOCK_STATUS_BASE = 12'h300;
  localparam bit [11:0] LOCK_SYNC_BASE = 12'h380;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  logic       [  NE-1:0] dump_valid = '0;
  logic       [  NE-1:0] dump_ready;
  dump_t      [  NE-1:0] dump_in = '0;
  logic                  upd_valid;
  loop_upd_t             upd;
  logic                  reacq_valid;
  logic       [CH_W-1:0] reacq_ch;
  acq_reacq_t            reacq;
  logic                  rec_valid;
  dump_rec_t             rec;
  logic                  rec_drop;
  logic                  done_valid;
  dump_rec_t             done_rec;
  reg_req_t              reg_req = '0;
  reg_rsp_t              reg_rsp;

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
      .o_reacq      (reacq),
      .o_rec_valid  (rec_valid),
      .i_rec_ready  (1'b1),
      .o_rec        (rec),
      .o_rec_drop   (rec_drop),
      .o_done_valid (done_valid),
      .o_done_rec   (done_rec),
      .i_reg_req    (reg_req),
      .o_reg_rsp    (reg_rsp)
  );

  string                   case_name;
  longint unsigned         seed;
  grd_chan_rng             rng;
  grd_chan_rng             sym_rng;
  // The loop model runs with every lock field at 0, which gives the loop engine's own results
  grd_loop_model           loop_model;
  grd_lock_model           lock_model;
  bit               [31:0] profile         [LOOP_PROFILES] [LOOP_PROFILE_WORDS];
  lock_stim                chans           [           NC];

  longint unsigned         cycle = 0;
  int unsigned             errors = 0;
  int unsigned             max_errors = 20;
  // Diagnostic only: leave the C/N0 value and the log fields out of the record check
  bit                      ignore_cn0 = 0;
  event                    bench_done;

  // Expected results of the dump in the loop engine
  bit                      in_flight = 0;
  int unsigned             flight_ch;
  longint unsigned         take_cycle;
  loop_upd_t               exp_upd;
  acq_reacq_t              exp_reacq;
  dump_rec_t               exp_rec;
  grd_lock_result_t        last_res;
  bit                      upd_seen;
  bit                      rec_seen;
  bit                      reg_seen;
  reg_rsp_t                reg_got;

  bit               [31:0] prev_word0      [           NC];

  // Figures and cover counts
  int unsigned             dumps = 0;
  int unsigned             reacq_seen = 0;
  int unsigned             hits            [string];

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

  function automatic void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  function automatic int unsigned count(string name);
    return hits.exists(name) ? hits[name] : 0;
  endfunction

  // Expected results of a dump at the cycle it is taken
  function automatic void predict(dump_t d);
    dump_t bare;
    loop_upd_t u;
    loop_out_t lo;
    grd_lock_result_t res;
    grd_lock_state_t prior;
    int k;
    prior = lock_model.state[d.ch];
    bare = d;
    bare.loop_cfg[2] = '0;
    bare.loop_cfg[3] = '0;
    loop_model.process(bare, u, lo);
    check(!loop_model.unknown_state, $sformatf("testbench: channel %0d without FIRST", d.ch));
    k = int'(d.loop_cfg[0][2:0]);
    lock_model.process(d, profile[k], lo, u, res);
    // The loop model ran without the lock fields, so a forced re-jump's clear of the jump
    // counters reaches its state here
    if (res.forced && d.track == TRACK_BJ && d.ch < NC) begin
      loop_model.state[d.ch].early = 0;
      loop_model.state[d.ch].late  = 0;
    end
    exp_upd = u;
    exp_reacq = '{
        ch: d.ch,
        port: d.port,
        code_slot: d.code_slot,
        code_len: d.code_len,
        boc_ratio: d.boc_ratio,
        boc_cos: d.boc_cos
    };
    exp_rec = grd_loop_model::record(d, lo, res.word0);

    last_res = res;
    if (res.stop) hit("stop");
    if (res.loss) hit("loss");
    if (res.stop_rejumps) hit("stop_rejumps");
    if (res.rejump) hit(d.track == TRACK_DE ? "rejump_de" : "rejump_bj");
    if (res.rejump && d.ctrl == CTRL_VECTOR) hit("rejump_vector");
    if (res.false_lock && d.flags[DFLAG_COMMIT]) hit("false_lock_commit");
    if (res.suspect) hit("suspect");
    if (res.av_set) hit("av_set");
    if (res.bit_sync_set) hit("bit_sync");
    if (res.sym_counted) hit("sym_counted");
    if (res.misfit) hit("misfit");
    if (res.slip) hit("slip");
    if (res.misfit && d.flags[DFLAG_COMMIT]) hit("misfit_commit");
    if (res.slip && d.ctrl == CTRL_VECTOR) hit("slip_vector");
    if (res.slip && prior.so + 1 >= d.ovl_len) hit("slip_wrap");
    if (res.sym_sync_set) hit("sym_sync");
    if (res.sym_sync_set && d.ovl_len > 32) hit("sym_sync_long");
    if (d.flags[DFLAG_FIRST] && prior.so != 0 && !prior.ss) hit("first_mid_search");
    if (res.sym_armed && prior.sl && !d.flags[DFLAG_FIRST]) hit("after_slip");
    if (res.sym_armed && !res.word0[10] && !prior.ss && !d.flags[DFLAG_FIRST])
      hit("search_unlocked");
    if (res.word0[11]) hit("code_lock");
    if (res.word0[10]) hit("phase_lock");
    if (res.cleared && !d.flags[DFLAG_FIRST]) hit("cleared");
    if (d.flags[DFLAG_HOST_STEP] && prior.av) hit("host_step_av");
    if (lo.correction) hit("correction");
    if (res.cn0 == 1023) hit("cn0_top");
    if (lo.fll_mode) hit("fll");
    if (prev_word0[d.ch][11] && !res.word0[11] && !d.flags[DFLAG_FIRST]) hit("code_unlock");
    if (prev_word0[d.ch][10] && !res.word0[10] && !lo.fll_mode && !d.flags[DFLAG_FIRST])
      hit("phase_unlock");
    if (res.rejump && d.track == TRACK_DE && $signed(lo.code_step) < 0) hit("rejump_late");
    if (res.forced) hit(d.track == TRACK_DE ? "forced_de" : "forced_bj");
    if (res.forced && d.track == TRACK_BJ && d.ctrl == CTRL_VECTOR) hit("forced_bj_vector");
    if (res.false_lock && d.track == TRACK_BJ && lo.jump && res.word0[14]) hit("jump_bj");
    if (res.av_set && d.track == TRACK_BJ) hit("av_set_bj");
    if (res.misfit && !res.slip) hit("misfit_held");
    if (res.sym_counted && !res.misfit && prior.mf != 0 && lock_model.state[d.ch].mf == 0)
      hit("misfit_forgotten");
    prev_word0[d.ch] = res.word0;
  endfunction

  function automatic string upd_diff(loop_upd_t got, loop_upd_t exp);
    string s;
    s = "";
    if (got.ch != exp.ch || got.cfg_ver != exp.cfg_ver) s = {s, " ch,ver"};
    if (got.rate_en != exp.rate_en || (exp.rate_en && (got.carr_rate_loop != exp.carr_rate_loop ||
                                                       got.code_rate_loop != exp.code_rate_loop ||
                                                       got.sc_rate_loop != exp.sc_rate_loop)))
      s = {s, " rates"};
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
    if (got.spacing_en != exp.spacing_en || (exp.spacing_en && got.spacing != exp.spacing))
      s = {s, " spacing"};
    if (got.slip != exp.slip) s = {s, $sformatf(" slip %0d/%0d", got.slip, exp.slip)};
    if (got.stop != exp.stop) s = {s, $sformatf(" stop %0d/%0d", got.stop, exp.stop)};
    return s;
  endfunction

  function automatic string beat_diff(bit [127:0] got, bit [127:0] exp);
    string s;
    string names[12] = '{
        "PF",
        "FLC_E",
        "RJ",
        "LC",
        "AC",
        "MF",
        "MS",
        "flags",
        "FLC_L",
        "lg(SN)",
        "lg(D)",
        "BR"
    };
    int lsb[12] = '{0, 24, 32, 36, 48, 58, 60, 64, 72, 80, 96, 112};
    int width[12] = '{24, 8, 4, 12, 10, 2, 1, 7, 8, 16, 16, 14};
    s = "";
    for (int f = 0; f < 12; f++)
    if (((got >> lsb[f]) & ((128'd1 << width[f]) - 1)) != ((exp >> lsb[f]) & ((128'd1 << width[f]) - 1)))
      s = {
        s,
        $sformatf(
            " %s %0d/%0d",
            names[f],
            32'((got >> lsb[f]) & ((128'd1 << width[f]) - 1)),
            32'((exp >> lsb[f]) & ((128'd1 << width[f]) - 1))
        )
      };
    if (got[63:61] != exp[63:61] || got[71] != exp[71] || got[127:126] != exp[127:126])
      s = {s, " reserved bits"};
    return s;
  endfunction

  always @(posedge clk) begin : bench
    cycle++;
    if (rst_n) begin
      for (int e = 0; e < NE; e++) begin
        if (dump_valid[e] && dump_ready[e] === 1'b1) begin
          check(!in_flight, "testbench: a second dump taken while one is in the loop engine");
          predict(dump_in[e]);
          in_flight  = 1;
          flight_ch  = dump_in[e].ch;
          take_cycle = cycle;
          upd_seen   = 0;
          rec_seen   = 0;
        end
      end

      if (upd_valid === 1'b1) begin
        string s;
        if (!in_flight || upd.ch != flight_ch || upd_seen) begin
          fail($sformatf("update for channel %0d without a dump in the loop engine", upd.ch));
        end else begin
          s = upd_diff(upd, exp_upd);
          if (s != "") fail($sformatf("channel %0d update (got/expected):%s", upd.ch, s));
          check(cycle - take_cycle <= UPDATE_LIMIT, "update later than 200 cycles");
          upd_seen = 1;
        end
      end else if (upd_valid !== 1'b0) fail("o_upd_valid unknown");

      if (reacq_valid === 1'b1) begin
        reacq_seen++;
        check(reacq === exp_reacq, $sformatf(
              "reacquisition request (got/expected): channel %0d/%0d port %0d/%0d slot %0d/%0d LEN %0d/%0d BOC %0d,%0d/%0d,%0d",
              reacq.ch,
              exp_reacq.ch,
              reacq.port,
              exp_reacq.port,
              reacq.code_slot,
              exp_reacq.code_slot,
              reacq.code_len,
              exp_reacq.code_len,
              reacq.boc_ratio,
              exp_reacq.boc_ratio,
              reacq.boc_cos,
              exp_reacq.boc_cos
              ));
      end
      check(
          reacq_valid === (upd_valid === 1'b1 && upd.stop === 1'b1) &&
            (reacq_valid !== 1'b1 || reacq_ch === upd.ch),
          $sformatf(
          "reacquisition request %b (channel %0d) with update valid %b, stop %b",
          reacq_valid,
          reacq_ch,
          upd_valid,
          upd.stop
          ));

      check(rec_drop !== 1'b1, "record dropped with the record path always ready");
      if (rec_valid === 1'b1) begin
        if (!in_flight || rec_seen) begin
          fail("record without a dump in the loop engine");
        end else begin
          string s;
          s = "";
          if (ignore_cn0) begin
            exp_rec.dump.loop_word0[9:0]   = rec.dump.loop_word0[9:0];
            exp_rec.loop.lock_beat[111:80] = rec.loop.lock_beat[111:80];
          end
          if (rec.dump.loop_word0 != exp_rec.dump.loop_word0)
            s = $sformatf(" loop word 0 %h/%h", rec.dump.loop_word0, exp_rec.dump.loop_word0);
          if (rec.dump.loop_word1 != exp_rec.dump.loop_word1) s = {s, " loop word 1"};
          if (rec.dump != exp_rec.dump && s == "") s = " dump fields";
          if (rec.loop.lock_beat != exp_rec.loop.lock_beat)
            s = {s, " lock beat", beat_diff(rec.loop.lock_beat, exp_rec.loop.lock_beat)};
          s = {s, grd_dump_rec::loop_diff(rec.loop, exp_rec.loop)};
          if (s != "") begin
            fail($sformatf(
                 "record of channel %0d epoch %0d (got/expected):%s", rec.dump.ch, rec.dump.epoch, s
                 ));
            $display(
                "    flags %b track %0d ctrl %0d e_p %0d M_0 %0d M_3 %0d M_4 %0d M_5 %0d M_6 %0d FL_RATIO %0d jump %0d correction %0d",
                rec.dump.flags[3:0], rec.dump.track, rec.dump.ctrl, $signed(exp_rec.loop.disc_pll),
                exp_rec.loop.mag[0], exp_rec.loop.mag[3], exp_rec.loop.mag[4], exp_rec.loop.mag[5],
                exp_rec.loop.mag[6], rec.dump.loop_cfg[3][7:0], exp_rec.loop.jump,
                exp_rec.loop.correction);
          end
          rec_seen = 1;
        end
      end else if (rec_valid !== 1'b0) fail("o_rec_valid unknown");

      if (in_flight && upd_seen && rec_seen) in_flight = 0;

      if (reg_rsp.valid === 1'b1) begin
        reg_seen = 1;
        reg_got  = reg_rsp;
      end
    end
    ->bench_done;
  end

  // Register port, one access at a time
  task automatic reg_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata);
    longint unsigned start;
    @(bench_done);
    reg_seen = 0;
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    @(bench_done);
    reg_req <= '0;
    start = cycle;
    while (!reg_seen && cycle < start + 16) @(bench_done);
    check(reg_seen, $sformatf("no register response for 0x%h", addr));
    check(!reg_got.error, $sformatf("register access to 0x%h answered an error", addr));
    rdata = reg_got.rdata;
  endtask

  task automatic write_profile(int k, bit [31:0] words[LOOP_PROFILE_WORDS]);
    bit [31:0] unused;
    for (int w = 0; w < LOOP_PROFILE_WORDS; w++) begin
      reg_access(1'b1, LOOP_REG_BASE + 12'(k * LOOP_PROFILE_WORDS + w), words[w], unused);
      profile[k][w] = words[w];
      loop_model.profile[k][w] = (w >= LOCK_PROFILE_LOCK0) ? 32'h0 : words[w];
    end
  endtask

  task automatic check_status(int unsigned c);
    bit [31:0] data;
    bit [31:0] want;
    reg_access(1'b0, LOCK_STATUS_BASE + 12'(c), 0, data);
    want = lock_model.status_read(c);
    if (ignore_cn0) want[9:0] = data[9:0];
    check(data == want, $sformatf(
          "LOCK_STATUS of channel %0d reads 0x%h, expected 0x%h", c, data, want));
    reg_access(1'b0, LOCK_SYNC_BASE + 12'(c), 0, data);
    want = lock_model.sync_read(c);
    check(data == want, $sformatf(
          "LOCK_SYNC of channel %0d reads 0x%h, expected 0x%h", c, data, want));
  endtask

  task automatic check_all_status();
    for (int c = 0; c < 128; c++) check_status(c);
  endtask

  // One dump through the loop engine, with its update and record
  task automatic send(dump_t d);
    int e;
    longint unsigned start;
    e = d.ch % NE;
    @(bench_done);
    dump_in[e] <= d;
    dump_valid[e] <= 1'b1;
    @(bench_done);
    start = cycle;
    while (!(in_flight && flight_ch == d.ch) && cycle < start + 1000) @(bench_done);
    check(in_flight, $sformatf("dump of channel %0d not taken", d.ch));
    dump_valid[e] <= 1'b0;
    while (in_flight && cycle < start + 1000) @(bench_done);
    check(!in_flight, $sformatf("update or record of channel %0d missing", d.ch));
    in_flight = 0;
    dumps++;
  endtask

  // The next dump of a channel, with LOCK_STATUS read after it; a stop request makes the next
  // one FIRST, as a new START would
  task automatic step(int unsigned c, int times = 1);
    repeat (times) begin
      send(chans[c].next(rng));
      chans[c].take_update(exp_upd);
      check_status(c);
      if (last_res.stop) chans[c].first_next = 1;
    end
  endtask

  // Profile with zero loop gains, so the taps alone decide the lock fields
  function automatic void quiet_profile(output bit [31:0] words[LOOP_PROFILE_WORDS]);
    foreach (words[w]) words[w] = 0;
    words[LP_FLL] = {8'h0, 8'd255, 16'd0};
    words[LP_BJ] = 32'd3;
    words[LOCK_PROFILE_LOCK0] = lock0_word(4, 3, 40, 80, 4);
    words[LOCK_PROFILE_LOCK1] = lock1_word(35, 30, 4, 2);
  endfunction

  task automatic use_profile(int k, bit [31:0] lock0, bit [31:0] lock1, bit [31:0] bj = 32'd3,
                             bit [31:0] de = 0);
    bit [31:0] words[LOOP_PROFILE_WORDS];
    quiet_profile(words);
    words[LP_BJ] = bj;
    words[LP_DE] = de;
    words[LOCK_PROFILE_LOCK0] = lock0;
    words[LOCK_PROFILE_LOCK1] = lock1;
    write_profile(k, words);
  endtask

  function automatic void setup(int unsigned c, track_mode_e track, int k, bit [31:0] loop2,
                                bit [31:0] loop3 = 32'd48, int unsigned boc_ratio = 2);
    chans[c].track = track;
    chans[c].boc_ratio = boc_ratio;
    chans[c].cfg[0] = 32'(k);
    chans[c].cfg[1] = {12'h0, 4'd10, 16'd43577};
    chans[c].cfg[2] = loop2;
    chans[c].cfg[3] = loop3;
    chans[c].first_next = 1;
  endfunction

  // Cases

  // C/N0 of a channel whose noise tap is placed two chips off, stepped through 25 to 55 dB-Hz
  task automatic case_cn0();
    int  c;
    real sigma;
    c = 1;
    use_profile(1, lock0_word(6, 3, 40, 80, 4), lock1_word(35, 30, 0, 0));
    setup(c, TRACK_CONV, 1, loop2_word(300, 20, 0, 0), 0, 0);
    sigma = 2000.0;
    chans[c].noise = sigma;
    for (int j = 0; j < TAPS; j++) chans[c].level[j] = (j == 0) ? 1.0 : 0.5;
    chans[c].level[7] = 0.0;
    for (int level = 0; level < 7; level++) begin
      real target;
      real a;
      int unsigned got;
      int tolerance;
      // A^2 / (2 sigma^2) = C/N0 T, with T = 1 ms
      target = 25.0 + 5.0 * ((level < 4) ? level : 6 - level) + 10.0 * (level % 2);
      if (target > 55.0) target = 55.0;
      a = sigma * $sqrt(2.0 * $pow(10.0, (target - 30.0) / 10.0));
      chans[c].amp = a;
      step(c, 400);
      got = last_res.cn0;
      $display("C/N0 %0.1f dB-Hz: cn0 %0.1f dB-Hz, code lock %0d", target, real'(got) / 10.0,
               last_res.word0[11]);
      // The estimate is biased and noisy at the weakest level, so the bound is wider there
      tolerance = (target < 30.0) ? 35 : 20;
      check(got >= int'(10.0 * target) - tolerance && got <= int'(10.0 * target) + tolerance,
            $sformatf("testbench: cn0 %0d far from the %0.1f dB-Hz of the stimulus", got, target));
      check_status(c);
    end
  endtask

  // Phase lock set and cleared through its hysteresis, and held off by the FLL
  task automatic case_phase();
    int c;
    bit [31:0] words[LOOP_PROFILE_WORDS];
    c = 2;
    use_profile(2, lock0_word(3, 2, 20, 40, 4), lock1_word(0, 0, 0, 0));
    setup(c, TRACK_CONV, 2, loop2_word(300, 20, 0, 0), 0, 0);
    // Jitter (cycles) against PL_ON 20 and PL_OFF 40 in 2^-9 cycle
    for (int j = 0; j < TAPS; j++) chans[c].level[j] = 0.3;
    chans[c].level[0] = 1.0;
    chans[c].phase = 0.0;
    for (int round = 0; round < 3; round++) begin
      chans[c].jitter = 0.005;
      step(c, 40);
      check(last_res.word0[10], "testbench: no phase lock at 0.005 cycle of jitter");
      chans[c].jitter = 0.06;
      step(c, 40);
      chans[c].jitter = 0.15;
      step(c, 40);
      check(!last_res.word0[10], "testbench: phase lock kept at 0.15 cycle of jitter");
    end
    chans[c].jitter = 0.06;
    step(c, 60);

    // FLL pull-in holds PL at 0 whatever the phase error
    quiet_profile(words);
    words[LOCK_PROFILE_LOCK0] = lock0_word(3, 2, 200, 250, 4);
    words[LP_FLL] = {8'h0, 8'd20, 16'd0};
    write_profile(3, words);
    chans[c].cfg[0] = 32'h8 | 32'd3;
    chans[c].jitter = 0.0;
    chans[c].first_next = 1;
    step(c, 30);
    check_status(c);
  endtask

  // Bit transitions at a chosen overlay residue, found in the histogram
  task automatic case_bitsync();
    for (int round = 0; round < 6; round++) begin
      int c;
      int unsigned res;
      int unsigned bit_len;
      c = 3 + round;
      bit_len = (round < 3) ? 20 : int'(rng.range(2, 19));
      res = int'(rng.range(0, bit_len - 1));
      use_profile(4, lock0_word(3, 2, 255, 255, 2), lock1_word(0, 0, 0, 0));
      setup(c, TRACK_CONV, 4, loop2_word(300, bit_len, int'(rng.range(2, 5)), 0), 0, 0);
      chans[c].bit_len = bit_len;
      chans[c].ovl_len = bit_len;
      chans[c].bit_res = res;
      chans[c].bit_seed = longint'(rng.next());
      chans[c].epoch = 32'(rng.range(0, 1000));
      chans[c].jitter = 0.01;
      chans[c].phase = 0.05;
      chans[c].pct_short = (round == 5) ? 5 : 0;
      chans[c].pct_skip = (round == 4) ? 5 : 0;
      chans[c].noise = 20000.0;
      step(c, 40 * bit_len + 40);
      check(last_res.word0[15], $sformatf(
            "testbench: no bit sync after %0d dumps", 40 * bit_len + 40));
      check(lock_model.state[c].br == res, $sformatf(
            "testbench: bit sync at residue %0d, the bits start at %0d", lock_model.state[c].br, res
            ));
      check_status(c);
    end
  endtask

  // Symbol search rounds on generated overlay codes
  typedef struct {
    int unsigned len;
    bit          pilot;
    int unsigned sym_count;
    int          pct_flip;
    bit          pl_toggle;
    bit          restart;
    bit          stale;
  } sym_round_t;

  // One channel searched from a random trial offset until symbol sync. The model checks every
  // dump; the stimulus then checks that sync came at the true alignment, that BR is the index
  // wiped with chip 0 and that SO counts the slips the channel took.
  task automatic sym_round(int c, sym_round_t round);
    int unsigned len;
    int unsigned limit;
    int unsigned symbol_start;
    int unsigned slips_before;
    int n;
    bit found;
    bit restarted;
    grd_lock_state_t st;

    len = round.len;
    use_profile(4, lock0_word(3, 2, 255, 255, 2), lock1_word(0, 0, 0, 0));
    use_profile(2, lock0_word(3, 2, 20, 40, 2), lock1_word(0, 0, 0, 0));
    setup(c, TRACK_CONV, round.pl_toggle ? 2 : 4, loop2_word(300, 20, 3, 0), loop3_word(
          48, round.sym_count), 0);
    chans[c].ctrl = rng.chance(40) ? CTRL_VECTOR : CTRL_SCALAR;
    chans[c].sym_mode = 1;
    overlay_code(rng, len, chans[c].ovl_code);
    chans[c].pilot = round.pilot;
    chans[c].sym_seed = longint'(rng.next());
    chans[c].ovl_en = 1;
    chans[c].ovl_len = len;
    chans[c].ovl_offset = int'(rng.range(0, len - 1));
    chans[c].sig_offset = rng.range(0, 100000);
    chans[c].jitter = 0.01;
    chans[c].phase = 0.05;
    chans[c].noise = 2000.0;
    chans[c].pct_flip = round.pct_flip;
    chans[c].pct_commit = round.stale ? 15 : 0;
    chans[c].pct_short = round.stale ? 3 : 0;
    chans[c].pct_skip = round.stale ? 3 : 0;
    limit = len * (round.sym_count * len + 3) + 2 * round.sym_count * len + 60;
    if (round.pct_flip != 0 || round.stale || round.pl_toggle) limit *= 4;
    $display(
        "symbol round on channel %0d: OVL_LEN %0d, %s, SYM_COUNT %0d, OVL_OFFSET %0d, signal offset %0d",
        c, len, round.pilot ? "pilot" : "data", round.sym_count, chans[c].ovl_offset,
        chans[c].sig_offset);

    // The stale round needs every slip but one, so a dropped slip takes SO round past OVL_LEN
    if (round.stale) chans[c].ovl_offset = int'((chans[c].sig_offset + 1) % len);
    // The restart round starts half a period off, so that slips come before the restart
    if (round.restart) chans[c].ovl_offset = int'((chans[c].sig_offset + len / 2) % len);
    symbol_start = (len - chans[c].ovl_offset % len) % len;

    found = 0;
    restarted = 0;
    for (n = 0; n < int'(limit) && !found; n++) begin
      if (round.restart && !restarted && (lock_model.state[c].so >= 2 || n == 30)) begin
        chans[c].first_next = 1;
        chans[c].sig_offset = rng.range(0, 100000);
        restarted = 1;
      end
      // Phase lock drops for 15 dumps in every 40, with few sign errors meanwhile
      if (round.pl_toggle) begin
        chans[c].phase  = 0.0;
        chans[c].jitter = (n % 40 >= 10 && n % 40 < 25) ? 0.12 : 0.005;
      end
      // A new version between the dump and its pass: channel control drops the slip
      if (round.stale && last_res.slip && rng.chance(50)) begin
        chans[c].cfg_ver += 2'd1;
        chans[c].slip_pending = 0;
        hit("slip_dropped");
      end
      step(c);
      found = lock_model.state[c].ss;
    end
    st = lock_model.state[c];
    $display("  %0d dumps, SS %0d, BR %0d, SO %0d, overlay index %0d", n, st.ss, st.br, st.so,
             chans[c].ovl_idx);
    check(found, $sformatf("testbench: no symbol sync on channel %0d after %0d dumps", c, limit));
    if (!found) return;
    check(
        st.br == symbol_start && st.bs, $sformatf(
        "testbench: BR %0d, BS %0d, the index wiped with chip 0 is %0d", st.br, st.bs, symbol_start
        ));
    check(chans[c].aligned(), $sformatf(
          "testbench: symbol sync on channel %0d at a wrong alignment (index %0d, epoch %0d)",
          c,
          chans[c].ovl_idx,
          chans[c].epoch
          ));
    if (!round.stale)
      check((longint'(chans[c].epoch) + st.so) % len == chans[c].ovl_idx, $sformatf(
            "testbench: SO %0d does not match the overlay index %0d at epoch %0d",
            st.so,
            chans[c].ovl_idx,
            chans[c].epoch
            ));

    // Sync holds and no further slip is sent
    slips_before = count("slip");
    step(c, round.sym_count * len + 10);
    check(count("slip") == slips_before, "testbench: a slip after symbol sync");
    check(lock_model.state[c].ss, "testbench: symbol sync lost without FIRST");
    chans[c].pct_commit = 0;
    chans[c].pct_short  = 0;
    chans[c].pct_skip   = 0;
  endtask

  // Channels on which the search is not armed: no slip is ever sent, and bit sync runs
  task automatic sym_unarmed(int c, int unsigned len, bit ovl_en, int unsigned sym_count,
                             int dumps);
    int unsigned slips_before;
    bit code[];
    use_profile(4, lock0_word(3, 2, 255, 255, 2), lock1_word(0, 0, 0, 0));
    setup(c, TRACK_CONV, 4, loop2_word(300, 20, 3, 0), loop3_word(48, sym_count), 0);
    chans[c].sym_mode = 1;
    overlay_code(rng, 20, code);
    chans[c].ovl_code = code;
    chans[c].pilot = 0;
    chans[c].sym_seed = longint'(rng.next());
    chans[c].ovl_en = ovl_en;
    chans[c].ovl_len = len;
    chans[c].sig_offset = rng.range(0, 100000);
    // With the right offset the wiped prompt changes sign at symbol edges only
    chans[c].ovl_offset = (len == 20) ? int'(chans[c].sig_offset % 20) : int'(rng.range(0, 5));
    chans[c].jitter = 0.01;
    chans[c].phase = 0.05;
    chans[c].noise = 2000.0;
    slips_before = count("slip");
    step(c, dumps);
    check(count("slip") == slips_before, $sformatf(
          "testbench: slip on channel %0d with OVL_LEN %0d, OVL_EN %0d, SYM_COUNT %0d",
          c,
          len,
          ovl_en,
          sym_count
          ));
  endtask

  task automatic case_symsync();
    sym_round_t rounds[$];
    grd_lock_state_t st;
    rounds.push_back('{25, 1, 2, 0, 0, 0, 0});
    rounds.push_back('{20, 1, 1, 0, 0, 0, 0});
    rounds.push_back('{10, 0, 3, 0, 0, 0, 0});
    rounds.push_back('{10, 0, 2, 2, 0, 0, 0});
    rounds.push_back('{20, 1, 1, 0, 1, 0, 0});
    rounds.push_back('{25, 1, 2, 0, 0, 1, 0});
    rounds.push_back('{20, 0, 2, 0, 0, 0, 1});
    rounds.push_back('{40, 1, 1, 0, 0, 0, 0});
    foreach (rounds[r]) sym_round(40 + r, rounds[r]);

    // Search off with the right offset: bit sync finds the symbol edge without slips
    sym_unarmed(60, 20, 1, 0, 400);
    st = lock_model.state[60];
    check(st.bs && st.br == (20 - chans[60].ovl_offset) % 20, $sformatf(
          "testbench: search off: BS %0d, BR %0d, the symbols start at index %0d",
          st.bs,
          st.br,
          (20 - chans[60].ovl_offset) % 20
          ));
    sym_unarmed(61, 1, 1, 3, 80);
    sym_unarmed(62, 0, 1, 3, 80);
    sym_unarmed(63, 20, 0, 2, 200);
  endtask

  // Symbol search at 35 dB-Hz over 1 ms dumps. The prompt's sign is wrong on a dump with the
  // probability p = Q(sqrt(2 C/N0 T)), about 6e-3, so a search at the right alignment sees false
  // sign changes. The specification gives at most about (OVL_LEN + 1) p^2 false slips per
  // counting dump at the right alignment, and a search of k slips without wrong signs ends
  // within k (2 OVL_LEN + 2) + SYM_COUNT OVL_LEN dumps of its first counting dump. Each trial
  // adds two dumps for the start, SYM_COUNT OVL_LEN for each false slip and each misfit at the
  // right alignment, which restart the count, and a period for each wrong sign, and checks its
  // slips and time against that. BR is read from LOCK_SYNC.
  typedef struct {
    int unsigned len;
    int unsigned sym_count;
    bit          pilot;
    int unsigned slips_min;
    int unsigned slips_max;
    // Dumps of a dwell at the right alignment with sync out of reach, 0 for a search
    int unsigned dwell;
  } noise_round_t;

  int unsigned noise_right_counted = 0;
  int unsigned noise_right_misfits = 0;
  int unsigned noise_false_slips = 0;
  real noise_expected = 0.0;
  real noise_p = 0.0;

  // Q(x) from erfc by Abramowitz and Stegun 7.1.26, within 1.5e-7
  function automatic real q_function(real x);
    real z;
    real t;
    real poly;
    z = x / $sqrt(2.0);
    t = 1.0 / (1.0 + 0.3275911 * z);
    poly = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (-1.453152027 +
        t * 1.061405429))));
    return 0.5 * poly * $exp(-z * z);
  endfunction

  task automatic sym_noise_round(int c, noise_round_t round);
    int unsigned len;
    int unsigned slips_needed;
    int unsigned symbol_start;
    int unsigned slips;
    int unsigned false_slips;
    int unsigned right_counted;
    int unsigned right_misfits;
    int unsigned wrong_signs;
    longint unsigned limit;
    longint unsigned bound;
    int n;
    bit [31:0] sync;
    grd_lock_state_t st;
    real snr;

    len = round.len;
    // A^2 / (2 sigma^2) = C/N0 T with C/N0 = 35 dB-Hz and T = 1 ms
    snr = $sqrt(2.0 * $pow(10.0, 3.5) * 1.0e-3);
    use_profile(3, lock0_word(3, 3, 60, 90, 2), lock1_word(0, 0, 0, 0));
    setup(c, TRACK_CONV, 3, loop2_word(300, 0, 0, 0), loop3_word(48, round.sym_count), 0);
    chans[c].sym_mode = 1;
    overlay_code(rng, len, chans[c].ovl_code);
    chans[c].pilot = round.pilot;
    chans[c].sym_seed = longint'(rng.next());
    chans[c].ovl_en = 1;
    chans[c].ovl_len = len;
    chans[c].sig_offset = rng.range(0, 100000);
    chans[c].noise = 2000.0;
    chans[c].amp = snr * chans[c].noise;
    chans[c].phase = 0.0;
    chans[c].jitter = 0.0;
    chans[c].pct_flip = 0;
    chans[c].pct_commit = 0;
    chans[c].pct_short = 0;
    chans[c].pct_skip = 0;
    // The trial offset needs slips_needed slips. Past 32 the symbol start is drawn at 32 or
    // more, so that LOCK_SYNC must give BR's high bits.
    slips_needed = int'(rng.range(round.slips_min, round.slips_max));
    do begin
      chans[c].sig_offset = rng.range(0, 100000);
      chans[c].ovl_offset = int'((chans[c].sig_offset + longint'(len - slips_needed)) % len);
      symbol_start = (len - chans[c].ovl_offset % len) % len;
    end while (len > 32 && symbol_start < 32);
    limit = (round.dwell != 0) ? round.dwell : 150_000;
    $display(
        "noisy symbol search on channel %0d: OVL_LEN %0d, %s, SYM_COUNT %0d, %0d slips needed, symbol start %0d, amplitude %0.2f sigma",
        c, len, round.pilot ? "pilot" : "data", round.sym_count, slips_needed, symbol_start, snr);

    slips = 0;
    false_slips = 0;
    right_counted = 0;
    right_misfits = 0;
    wrong_signs = 0;
    for (n = 0; n < int'(limit) && !lock_model.state[c].ss; n++) begin
      step(c);
      if (($signed(exp_rec.dump.taps[0][0]) < 0) != (chans[c].last_sign < 0.0)) wrong_signs++;
      if (last_res.slip) slips++;
      if (chans[c].aligned()) begin
        if (last_res.sym_counted) right_counted++;
        if (last_res.misfit) right_misfits++;
        if (last_res.slip) false_slips++;
      end
    end
    st = lock_model.state[c];
    reg_access(1'b0, LOCK_SYNC_BASE + 12'(c), 0, sync);
    bound = 64'(slips) * 64'(2 * len + 2) +
        64'(1 + false_slips + right_misfits) * 64'(round.sym_count * len) + 2 +
        64'(wrong_signs) * 64'(len);
    if (round.dwell != 0) $display("  dwell of %0d dumps, SS %0d", n, st.ss);
    else $display(
        "  sync after %0d dumps (bound %0d): %0d slips, %0d of them false, %0d wrong signs, %0d counting dumps and %0d misfits at the right alignment, LOCK_SYNC 0x%h",
        n, bound, slips, false_slips, wrong_signs, right_counted, right_misfits, sync);
    noise_right_counted += right_counted;
    noise_right_misfits += right_misfits;
    noise_false_slips += false_slips;
    noise_expected += real'(len + 1) * noise_p * noise_p * real'(right_counted);
    if (round.dwell != 0) return;
    check(st.ss, $sformatf("testbench: no symbol sync on channel %0d after %0d dumps", c, limit));
    if (!st.ss) return;
    check(chans[c].aligned(), $sformatf("testbench: symbol sync on channel %0d at a wrong alignment", c));
    check(false_slips != 0 || slips < len, $sformatf(
          "testbench: %0d slips without a false one, more than OVL_LEN - 1", slips));
    check(slips == slips_needed + len * false_slips, $sformatf(
          "testbench: %0d slips, the alignment needs %0d and %0d false slips add %0d each",
          slips, slips_needed, false_slips, len));
    check(64'(n) <= bound, $sformatf("testbench: sync after %0d dumps, the bound is %0d", n, bound));
    check(sync[15] && sync[14] && sync[13:0] == 14'(symbol_start), $sformatf(
          "testbench: LOCK_SYNC 0x%h, the symbol starts at overlay index %0d", sync, symbol_start));
  endtask

  task automatic case_symsync_noise();
    noise_round_t rounds[$];
    real margin;
    noise_p = q_function($sqrt(2.0 * $pow(10.0, 3.5) * 1.0e-3));
    // Searches over most alignments, and long stays at the right one for the false slips
    rounds.push_back('{25, 2, 1, 5, 24, 0});
    rounds.push_back('{25, 2, 0, 5, 24, 0});
    rounds.push_back('{25, 8, 1, 0, 2, 0});
    rounds.push_back('{100, 1, 1, 3, 12, 0});
    rounds.push_back('{100, 2, 0, 3, 12, 0});
    rounds.push_back('{100, 2, 1, 0, 2, 0});
    rounds.push_back('{25, 255, 1, 0, 0, 20_000});
    foreach (rounds[r]) sym_noise_round(70 + r, rounds[r]);

    // False slips against the specification's figure, with three standard deviations and one
    // slip of margin
    margin = noise_expected + 3.0 * $sqrt(noise_expected) + 1.0;
    $display(
        "noisy symbol search: p = %0.5f, %0d counting dumps and %0d misfits at the right alignment, %0d false slips against %0.2f expected (limit %0.2f)",
        noise_p, noise_right_counted, noise_right_misfits, noise_false_slips, noise_expected, margin);
    check(real'(noise_false_slips) <= margin, $sformatf(
          "testbench: %0d false slips, the specification's rate gives %0.2f", noise_false_slips,
          noise_expected));
    check(noise_right_misfits >= 3, $sformatf(
          "testbench: only %0d misfits at the right alignment, the noise gives too few false sign changes",
          noise_right_misfits));
  endtask

  // Double-estimator false lock on side taps: re-jumps, then a stop after RJ_LIMIT
  task automatic case_false_lock();
    for (int round = 0; round < 4; round++) begin
      int c;
      int rj_limit;
      c = 10 + round;
      rj_limit = (round == 3) ? 0 : round + 1;
      use_profile(5, lock0_word(3, 2, 60, 90, 8), lock1_word(0, 0, 3 + round, rj_limit));
      setup(c, TRACK_DE, 5, loop2_word(300, 20, 0, 0), 40, 2);
      chans[c].ctrl = (round == 2) ? CTRL_VECTOR : CTRL_SCALAR;
      chans[c].tap_ofs = '{0, 64, -64, 0, 0, 256 + 64 * round, -256 - 32 * round, -700};
      chans[c].level = '{1.0, 0.8, 0.8, 0.8, 0.8, 0.2, 0.2, 0.0};
      step(c, 40);
      check(last_res.word0[13], "testbench: ambiguity not valid after a clean start");
      for (int attempt = 0; attempt < 6; attempt++) begin
        bit stopped;
        // One side tap on the peak and the other clear of it, alternately early and late
        chans[c].level[5] = (attempt % 2) ? 0.3 : 1.1;
        chans[c].level[6] = (attempt % 2) ? 1.1 : 0.3;
        stopped = 0;
        for (int n = 0; n < 40 && !stopped; n++) begin
          step(c);
          stopped = last_res.stop;
          if (last_res.rejump || stopped) break;
        end
        check_status(c);
        if (stopped) break;
      end
      chans[c].level[5] = 0.2;
      chans[c].level[6] = 0.2;
      step(c, 10);
    end
  endtask

  // Hits of one side of the bump-jumping monitor until its forced re-jump, which must step the
  // code by that side's tap alone. The dumps never win meanwhile.
  task automatic skew_side(int unsigned c, int side, string what);
    int forced_before;
    forced_before = count("forced_bj");
    for (int n = 0; n < 10 && count("forced_bj") == forced_before; n++) begin
      step(c);
      check(!last_res.win, $sformatf("testbench: %s: dump %0d won", what, n));
      check(!last_res.word0[13] || n < 2, $sformatf("testbench: %s: ambiguity valid at dump %0d", what, n));
    end
    check(count("forced_bj") == forced_before + 1 && exp_upd.step_en &&
          exp_upd.code_step == 64'(longint'(chans[c].tap_ofs[side]) <<< 40) && exp_upd.sc_step == 0,
          $sformatf("testbench: %s: no forced re-jump to tap %0d", what, side));
    check_status(c);
  endtask

  // The comparison of the two sides in bump-jumping (FL_RATIO 52, FL_SKEW 48). Alike sides
  // confirm. A peak between the early taps, each under FL_RATIO but with the early sum ahead by
  // 1.1 prompts, hits the early side, and so does one tap of opposite sign above FL_RATIO. The
  // late side mirrors it, and without FL_SKEW the same taps win.
  task automatic case_skew();
    int c;
    c = 26;
    use_profile(6, lock0_word(3, 2, 60, 90, 2), lock1_word(0, 0, 5, 0), 32'd4);
    setup(c, TRACK_BJ, 6, loop2_word(300, 20, 0, 0), {8'h0, 8'd48, 8'h0, 8'd52}, 2);
    chans[c].tap_ofs = '{0, 32, -32, 128, -128, 256, -256, -768};
    chans[c].level = '{1.0, 0.9, 0.9, -0.5, -0.5, 0.2, 0.2, 0.0};
    step(c, 20);
    check(last_res.word0[13], "testbench: ambiguity not valid with alike sides");

    chans[c].level = '{1.0, 0.9, 0.9, -0.7, -0.1, 0.6, 0.1, 0.0};
    skew_side(c, 5, "early sum ahead");
    chans[c].level = '{1.0, 0.9, 0.9, -0.5, -0.5, 0.2, 0.2, 0.0};
    step(c, 20);
    check(last_res.word0[13], "testbench: ambiguity not valid again with alike sides");

    chans[c].level = '{1.0, 0.9, 0.9, -0.9, -0.5, 0.2, 0.2, 0.0};
    skew_side(c, 5, "very early tap of opposite sign above FL_RATIO");
    chans[c].level = '{1.0, 0.9, 0.9, -0.5, -0.5, 0.2, 0.2, 0.0};
    step(c, 20);

    chans[c].level = '{1.0, 0.9, 0.9, -0.1, -0.7, 0.1, 0.6, 0.0};
    skew_side(c, 6, "late sum ahead");
    chans[c].level = '{1.0, 0.9, 0.9, -0.5, -0.5, 0.2, 0.2, 0.0};
    step(c, 20);
    check(last_res.word0[13], "testbench: ambiguity not valid after the late re-jump");

    c = 27;
    setup(c, TRACK_BJ, 6, loop2_word(300, 20, 0, 0), 32'd52, 2);
    chans[c].tap_ofs = '{0, 32, -32, 128, -128, 256, -256, -768};
    chans[c].level = '{1.0, 0.9, 0.9, -0.7, -0.1, 0.6, 0.1, 0.0};
    step(c, 20);
    check(last_res.win && last_res.word0[13] && count("forced_bj") == 3,
          "testbench: without FL_SKEW taps under FL_RATIO do not win");
    check_status(c);
  endtask

  // Bump-jumping: its jumps are re-jumps and end in a stop after RJ_LIMIT. The side taps then
  // see a peak that neither bump-jumping tap beats the prompt on: each forced re-jump steps the
  // code by the side tap's offset alone and clears the jump counters, the ambiguity is confirmed
  // only while neither side tap hits, and failed re-jumps stop the channel.
  task automatic case_bump();
    int c;
    c = 23;
    use_profile(6, lock0_word(3, 2, 60, 90, 2), lock1_word(0, 0, 5, 3), 32'd4);
    setup(c, TRACK_BJ, 6, loop2_word(300, 20, 0, 0), 48, 2);
    chans[c].tap_ofs = '{0, 32, -32, 128, -128, 256, -256, -768};
    chans[c].level = '{1.0, 0.9, 0.9, 0.5, 0.5, 0.2, 0.2, 0.0};
    step(c, 30);
    check(last_res.word0[13], "testbench: ambiguity not valid in bump-jumping with quiet side taps");
    for (int attempt = 0; attempt < 6 && !last_res.stop; attempt++) begin
      int forced_before;
      forced_before = count("forced_bj");
      chans[c].level[5] = (attempt % 2) ? 0.2 : 1.2;
      chans[c].level[6] = (attempt % 2) ? 1.2 : 0.2;
      // The bump-jumping taps count up meanwhile without reaching BJ_THR
      chans[c].level[3] = 1.1;
      for (int n = 0; n < 30 && count("forced_bj") == forced_before && !last_res.stop; n++) begin
        if (n % 4 == 3) chans[c].level[3] = 0.5;
        else chans[c].level[3] = 1.1;
        step(c);
        // The flag holds until the counts make the channel suspect, on the third hit
        check(!last_res.word0[13] || n < 2, "testbench: ambiguity valid while a side tap hits");
      end
      if (count("forced_bj") > forced_before) begin
        check(exp_upd.step_en && exp_upd.code_step == 64'(longint'(chans[c].tap_ofs[(attempt % 2) ? 6 : 5]) <<< 40)
              && exp_upd.sc_step == 0, "testbench: forced re-jump steps in bump-jumping mode");
        check(lock_model.state[c].flc_e == 0 && lock_model.state[c].flc_l == 0 &&
              loop_model.state[c].early == 0 && loop_model.state[c].late == 0,
              "testbench: counters left after a forced re-jump");
      end
      check_status(c);
    end
    check(last_res.stop && last_res.stop_rejumps, "testbench: no stop after failed re-jumps");
    chans[c].level = '{1.0, 0.9, 0.9, 0.5, 0.5, 0.2, 0.2, 0.0};
    step(c, 20);
    check_status(c);

    // The same signal without side taps (FL_THR 0) never confirms the ambiguity
    c = 24;
    use_profile(7, lock0_word(3, 2, 60, 90, 2), lock1_word(0, 0, 0, 0), 32'd4);
    setup(c, TRACK_BJ, 7, loop2_word(300, 20, 0, 0), 48, 2);
    chans[c].tap_ofs = '{0, 32, -32, 128, -128, 256, -256, -768};
    chans[c].level = '{1.0, 0.9, 0.9, 0.5, 0.5, 0.2, 0.2, 0.0};
    step(c, 40);
    check(!last_res.word0[13] && lock_model.state[c].ac == 0,
          "testbench: ambiguity confirmed in bump-jumping without side taps");
    check_status(c);

    c = 20;
    use_profile(6, lock0_word(3, 2, 60, 90, 2), lock1_word(0, 0, 0, 3), 32'd4);
    setup(c, TRACK_BJ, 6, loop2_word(300, 20, 0, 0), 0, 1);
    chans[c].tap_ofs = '{0, 128, -128, 128, -128, 300, -300, 600};
    for (int n = 0; n < 12; n++) begin
      chans[c].level[3] = (n % 3 == 0) ? 1.2 : 0.5;
      chans[c].level[4] = (n % 3 == 1) ? 1.2 : 0.5;
      step(c, 12);
      check_status(c);
    end
  endtask

  // Loss of lock after 16 LOSS_LIMIT dumps without code lock
  task automatic case_loss();
    int c;
    c = 21;
    use_profile(7, lock0_word(2, 2, 60, 90, 2), lock1_word(40, 35, 0, 0));
    setup(c, TRACK_CONV, 7, loop2_word(300, 20, 0, 2), 0, 0);
    chans[c].amp = 100000.0;
    step(c, 20);
    check(last_res.word0[11], "testbench: no code lock on a strong signal");
    chans[c].amp = 500.0;
    for (int n = 0; n < 80 && !last_res.stop; n++) step(c);
    check(last_res.loss, "testbench: no loss of lock on a lost signal");
    check_status(c);
    chans[c].amp = 100000.0;
    step(c, 10);
    check_status(c);
  endtask

  // Ambiguity flag through corrections, jumps, suspicion and hand-overs: never valid within
  // 4 CONFIRM dumps of a clear
  task automatic case_ambiguity();
    int c;
    int unsigned since;
    int unsigned confirm;
    real deltas[4] = '{4096.0, 4095.0, -4096.0, -4095.0};

    // Double-estimator agreement: with quiet side taps a dump wins only while |delta_14| < 2^12
    c = 25;
    use_profile(1, lock0_word(3, 2, 60, 90, 2), lock1_word(0, 0, 6, 0));
    setup(c, TRACK_DE, 1, loop2_word(300, 20, 0, 0), 48, 2);
    chans[c].tap_ofs = '{0, 64, -64, 0, 0, 208, -208, -768};
    chans[c].level = '{1.0, 0.8, 0.8, 0.8, 0.8, 0.2, 0.2, 0.0};
    step(c, 12);
    foreach (deltas[e]) begin
      chans[c].sc_offset = deltas[e] / 16384.0;
      step(c);
      check(int'($signed(exp_rec.loop.sc_diff)) == int'(deltas[e]), $sformatf(
            "testbench: delta_14 %0d, the stimulus meant %0d", $signed(exp_rec.loop.sc_diff),
            int'(deltas[e])));
      check(last_res.win == (e % 2 == 1), $sformatf(
            "testbench: delta_14 %0d: the dump %s", int'(deltas[e]), last_res.win ? "wins" : "loses"));
      hit(last_res.win ? "agree_edge_win" : "agree_edge_lose");
    end
    chans[c].sc_offset = 0.0;
    step(c, 10);
    check_status(c);

    c = 22;
    confirm = 3;
    use_profile(0, lock0_word(3, 2, 60, 90, confirm), lock1_word(0, 0, 6, 3), 32'd3, {
                16'd0, 16'd65535});
    setup(c, TRACK_DE, 0, loop2_word(300, 20, 0, 0), 48, 2);
    chans[c].cfg[0] = 32'h200;
    chans[c].tap_ofs = '{0, 64, -64, 0, 0, 256, -256, -700};
    since = 0;
    for (int n = 0; n < 600; n++) begin
      chans[c].sc_offset  = rng.chance(4) ? 0.75 : 0.0;
      chans[c].level[5]   = rng.chance(15) ? 1.1 : 0.2;
      chans[c].level[3]   = rng.chance(20) ? 1.2 : 0.5;
      chans[c].pct_commit = 3;
      if (rng.chance(2)) begin
        chans[c].track = (chans[c].track == TRACK_DE) ? TRACK_BJ : TRACK_DE;
        chans[c].cfg_ver += 2'd1;
      end
      if (rng.chance(1)) chans[c].first_next = 1;
      step(c);
      if (last_res.beat[68]) since = 0;
      else since++;
      check(!last_res.word0[13] || since >= 4 * confirm, $sformatf(
            "testbench: ambiguity valid %0d dumps after it was cleared", since));
      if (n % 50 == 0) check_status(c);
    end
  endtask

  // Random dumps with every lock field drawn over its range
  task automatic case_random(int count);
    for (int k = 0; k < LOOP_PROFILES; k++) begin
      bit [31:0] words[LOOP_PROFILE_WORDS];
      quiet_profile(words);
      words[LP_BJ] = 32'(rng.range(0, 6));
      words[LP_DE] = {16'(rng.range(0, 4000)), 16'(rng.range(0, 65535))};
      words[LP_FLL] = {8'h0, 8'(rng.range(0, 12)), 16'(rng.range(0, 3000))};
      words[LOCK_PROFILE_LOCK0] = rng.chance(
          20
      ) ? 32'(rng.next()) : lock0_word(
          int'(rng.range(
              0, 15
          )),
          int'(rng.range(
              0, 15
          )),
          int'(rng.range(
              0, 80
          )),
          int'(rng.range(
              20, 255
          )),
          int'(rng.range(
              0, 8))
      );
      words[LOCK_PROFILE_LOCK1] = rng.chance(
          20
      ) ? (32'(rng.next()) & 32'h0FFF_FFFF) : lock1_word(
          int'(rng.range(
              0, 60
          )),
          int'(rng.range(
              0, 60
          )),
          int'(rng.range(
              0, 8
          )),
          int'(rng.range(
              0, 4))
      );
      write_profile(k, words);
    end
    foreach (chans[c]) begin
      chans[c].first_next = 1;
      chans[c].pct_host_step = 3;
    end
    for (int n = 0; n < count; n++) begin
      int c;
      c = int'(rng.range(0, NC - 1));
      if (chans[c].first_next || rng.chance(2)) begin
        chans[c].track = track_mode_e'(rng.range(0, 2));
        chans[c].ctrl = ctrl_mode_e'(rng.range(0, 2));
        chans[c].boc_ratio = rng.chance(70) ? int'(rng.range(0, 4)) : int'(rng.range(0, 31));
        chans[c].boc_cos = rng.chance(50);
        chans[c].port = int'(rng.range(0, 3));
        chans[c].code_slot = int'(rng.range(0, 63));
        chans[c].len = int'(rng.range(256, 16384));
        chans[c].cfg[0] = 32'(rng.next()) & 32'h3FF;
        chans[c].cfg[1] = {12'h0, 4'd10, 16'd43577};
        chans[c].cfg[2] = rng.chance(
            30
        ) ? 32'(rng.next()) : loop2_word(
            int'(rng.range(
                -400, 400
            )),
            int'(rng.range(
                0, 22
            )),
            int'(rng.range(
                0, 6
            )),
            int'(rng.range(
                0, 4))
        );
        chans[c].cfg[3] = 32'(rng.next());
        if (rng.chance(70)) chans[c].cfg[3][7:0] = 8'(rng.range(16, 80));
        for (int j = 0; j < TAPS; j++) chans[c].tap_ofs[j] = int'(rng.range(-2048, 2047));
        chans[c].tap_ofs[0] = 0;
        chans[c].bit_len = int'(rng.range(0, 20));
        chans[c].ovl_len = rng.chance(70) ? chans[c].bit_len : int'(rng.range(0, 40));
        chans[c].bit_res = int'(rng.range(0, 19));
        chans[c].epoch = rng.chance(20) ? 32'(rng.next()) : 32'(rng.range(0, 300));
        chans[c].amp = real'(longint'(1) << rng.range(4, 22));
        chans[c].noise = chans[c].amp * real'(rng.range(1, 300)) / 1000.0;
        chans[c].jitter = real'(rng.range(0, 100)) / 1000.0;
        chans[c].pct_short = int'(rng.range(0, 5));
        chans[c].pct_commit = int'(rng.range(0, 5));
        chans[c].pct_skip = int'(rng.range(0, 5));
        chans[c].first_next = 1;
        // Overlay fields from a sequence of their own, so the draws above stay as they were
        chans[c].ovl_en = sym_rng.chance(30);
        chans[c].ovl_offset = int'(sym_rng.range(0, 63));
        if (sym_rng.chance(40)) chans[c].cfg[3][15:8] = 8'(sym_rng.range(1, 3));
        chans[c].sym_mode = sym_rng.chance(50) && chans[c].ovl_len != 0;
        if (chans[c].sym_mode) begin
          bit code[];
          overlay_code(sym_rng, chans[c].ovl_len, code);
          chans[c].ovl_code = code;
          chans[c].pilot = sym_rng.chance(50);
          chans[c].sym_seed = longint'(sym_rng.next());
          chans[c].sig_offset = sym_rng.range(0, 100000);
          chans[c].pct_flip = int'(sym_rng.range(0, 3));
        end
      end
      for (int j = 1; j < TAPS; j++)
      if (rng.chance(10)) chans[c].level[j] = real'(rng.range(0, 130)) / 100.0;
      chans[c].sc_offset = rng.chance(10) ? real'(rng.range(-200, 200)) / 100.0 : 0.0;
      if (rng.chance(2)) begin
        chans[c].track = track_mode_e'(rng.range(0, 2));
        chans[c].cfg_ver += 2'd1;
      end
      step(c);
      if (n % 97 == 0) check_status(c);
    end
    check_all_status();
  endtask

  task automatic require(string name, int unsigned at_least = 1);
    check(count(name) >= at_least, $sformatf(
          "testbench: %s reached %0d times, the case needs %0d", name, count(name), at_least));
  endtask

  initial begin
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("MAX_ERRORS=%d", max_errors)) begin
    end
    ignore_cn0 = $test$plusargs("IGNORE_CN0");
    rng = new(seed);
    sym_rng = new(seed ^ 64'h5359_4D00);
    loop_model = new(NC);
    lock_model = new(NC);
    foreach (chans[c]) begin
      chans[c] = new(c);
      chans[c].sym_rng = new(seed * 1000 + c);
      chans[c].step_rng = new(seed * 1000 + c + 500);
    end
    foreach (profile[k, w]) profile[k][w] = 0;
    $display("tb_loop_lock: case %s, seed %0d, %0d engines, %0d channels", case_name, seed, NE, NC);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(bench_done);
    check_all_status();

    case (case_name)
      "cn0": begin
        case_cn0();
        require("code_lock");
        require("code_unlock");
      end
      "phase": begin
        case_phase();
        require("phase_lock");
        require("phase_unlock", 3);
        require("fll");
      end
      "bitsync": begin
        case_bitsync();
        require("bit_sync", 6);
      end
      "falselock": begin
        case_false_lock();
        require("rejump_de", 4);
        require("rejump_vector");
        require("rejump_late");
        require("stop_rejumps", 2);
        require("suspect");
      end
      "skew": begin
        case_skew();
        require("forced_bj", 3);
        require("av_set_bj", 4);
      end
      "bump": begin
        case_bump();
        require("rejump_bj", 6);
        require("forced_bj", 3);
        require("av_set_bj");
        require("stop_rejumps", 2);
      end
      "loss": begin
        case_loss();
        require("loss");
      end
      "ambiguity": begin
        case_ambiguity();
        require("av_set", 5);
        require("correction");
        require("cleared", 10);
        require("agree_edge_win", 2);
        require("agree_edge_lose", 2);
      end
      "symsync": begin
        case_symsync();
        require("sym_sync", 8);
        require("slip", 30);
        require("misfit_commit");
        require("slip_dropped");
        require("slip_vector");
        require("slip_wrap");
        require("first_mid_search");
        require("sym_sync_long");
        require("after_slip", 20);
        require("search_unlocked", 3);
        require("bit_sync");
        require("misfit_held");
      end
      "symsync_noise": begin
        case_symsync_noise();
        require("sym_sync", 4);
        require("sym_sync_long");
        require("misfit_forgotten");
      end
      "random": begin
        case_random(4000);
        require("stop", 5);
        require("rejump_de");
        require("rejump_bj");
        require("av_set");
        require("bit_sync");
        require("phase_lock");
        require("code_lock");
        require("slip");
        require("sym_sync");
        require("forced_bj");
        require("forced_de");
        require("host_step_av");
      end
      default: fail($sformatf("unknown case %s", case_name));
    endcase
    check_all_status();

    begin
      string names;
      names = "";
      foreach (hits[name]) names = {names, $sformatf(" %s=%0d", name, hits[name])};
      $display("dumps %0d, reacquisition requests %0d, reached:%s", dumps, reacq_seen, names);
    end
    check(reacq_seen == count("stop"), $sformatf(
          "%0d reacquisition requests for %0d stop requests", reacq_seen, count("stop")));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
