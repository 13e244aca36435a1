// Loop engine reference model: discriminators, loop filters and updates, one dump at a time

// Profile word offsets (word index inside a profile)
localparam int LP_KP1 = 0;
localparam int LP_KP2 = 1;
localparam int LP_KP3 = 2;
localparam int LP_KF0 = 3;
localparam int LP_KF1 = 4;
localparam int LP_KF2 = 5;
localparam int LP_KD1 = 6;
localparam int LP_KD2 = 7;
localparam int LP_KS1 = 8;
localparam int LP_KS2 = 9;
localparam int LP_FLL = 10;
localparam int LP_DE = 11;
localparam int LP_SPACING = 12;
localparam int LP_BJ = 13;

// Profile window in reg_req_t word addresses (byte address bits [13:2])
localparam bit [11:0] LOOP_REG_BASE = 12'h200;
localparam int LOOP_REG_WORDS = LOOP_PROFILES * LOOP_PROFILE_WORDS;

// Loop state of one channel between dumps
typedef struct {
  bit          fll;
  int          lock_count;
  longint      w1;
  longint      w2;
  longint      u;
  longint      v;
  longint      f;
  longint      sf;
  int          early;
  int          late;
  bit [31:0]   theta_prev;
  bit          prev_valid;
  track_mode_e track;
} grd_loop_state_t;

class grd_loop_model;
  int unsigned            num_channels;
  bit              [31:0] profile       [LOOP_PROFILES] [LOOP_PROFILE_WORDS];
  grd_loop_state_t        state         [           ];
  // A channel has state once a FIRST dump has been seen since reset
  bit                     known         [           ];
  longint unsigned        angle_table   [CORDIC_STAGES];
  // Set by process() when a dump needs state the model does not hold
  bit                     unknown_state;
  // Corner cases reached, for the testbench's cover checks
  int unsigned            hits[string];
  // Loop word 0 of the last dump (lock supervisor fields and frequency lock)
  bit              [31:0] last_word0;
  // LOCK_STATUS and LOCK_SYNC of every channel
  bit              [31:0] lock_status   [           ];
  bit              [31:0] lock_sync     [           ];
  grd_lock_model          lock;

  function new(int unsigned num_channels);
    this.num_channels = num_channels;
    state = new[num_channels];
    known = new[num_channels];
    lock_status = new[num_channels];
    lock_sync = new[num_channels];
    build_angle_table();
    lock = new(num_channels);
    reset();
  endfunction

  // A_i = round(2^32 atan(2^-i) / (2 pi)), checked against the figures the specification gives
  function void build_angle_table();
    real two_pi;
    two_pi = 6.283185307179586;
    for (int i = 0; i < CORDIC_STAGES; i++)
    angle_table[i] = longint'($atan(1.0 / real'(longint'(1) << i)) * 4294967296.0 / two_pi);
    if (angle_table[0] != 536870912 || angle_table[1] != 316933406 || angle_table[2] != 167458907 ||
        angle_table[3] != 85004756 || angle_table[23] != 81)
      $fatal(
          1,
          "loop model: CORDIC angle table %0d %0d %0d %0d .. %0d differs from the specification",
          angle_table[0],
          angle_table[1],
          angle_table[2],
          angle_table[3],
          angle_table[23]
      );
  endfunction

  function void reset();
    foreach (profile[k, w]) profile[k][w] = '0;
    foreach (known[c]) known[c] = 0;
    foreach (lock_status[c]) lock_status[c] = '0;
    foreach (lock_sync[c]) lock_sync[c] = '0;
    lock.reset();
  endfunction

  // Profile registers

  static function bit [31:0] reg_mask(int word);
    case (word)
      LP_FLL: return 32'h00FF_FFFF;
      LP_DE: return 32'hFFFF_FFFF;
      LP_SPACING: return 32'h0007_07FF;
      LP_BJ: return 32'h0000_00FF;
      14: return 32'hFFFF_FFFF;
      15: return 32'h0FFF_FFFF;
      default: return 32'h001F_FFFF;
    endcase
  endfunction

  static function bit in_window(bit [11:0] addr);
    return addr >= LOOP_REG_BASE && addr < LOOP_REG_BASE + LOOP_REG_WORDS;
  endfunction

  function void reg_write(bit [11:0] addr, bit [31:0] data);
    int index;
    if (!in_window(addr)) return;
    index = int'(addr - LOOP_REG_BASE);
    profile[index/LOOP_PROFILE_WORDS][index%LOOP_PROFILE_WORDS] = data &
        reg_mask(index % LOOP_PROFILE_WORDS);
  endfunction

  function bit [31:0] reg_read(bit [11:0] addr);
    int index;
    if (!in_window(addr)) return '0;
    index = int'(addr - LOOP_REG_BASE);
    return profile[index/LOOP_PROFILE_WORDS][index%LOOP_PROFILE_WORDS];
  endfunction

  // Arithmetic helpers

  function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  function longint sat(longint x, int bits);
    longint hi;
    longint lo;
    hi = (longint'(1) <<< (bits - 1)) - 1;
    lo = -(longint'(1) <<< (bits - 1));
    if (x > hi || x < lo) hit($sformatf("sat_%0d", bits));
    if (x > hi) return hi;
    if (x < lo) return lo;
    return x;
  endfunction

  static function int bitlen(longint x);
    int n;
    n = 0;
    while (x > 0) begin
      n++;
      x = x >> 1;
    end
    return n;
  endfunction

  // g(G, e): signed mantissa times e, scaled by the signed power of two
  static function longint gain(bit [31:0] word, longint e);
    longint m;
    int k;
    longint p;
    m = longint'($signed(word[15:0]));
    k = int'($signed(word[20:16]));
    p = m * e;
    if (k >= 0) return p <<< k;
    return p >>> (-k);
  endfunction

  // s min(floor(|n| 2^14 / d), 32767), 0 for d = 0
  function longint div(longint n, longint d);
    longint q;
    longint magnitude;
    if (d == 0) begin
      hit("div_zero");
      return 0;
    end
    magnitude = (n < 0) ? -n : n;
    q = (magnitude <<< 14) / d;
    if (q > 32767) begin
      hit("div_clamp");
      q = 32767;
    end
    return (n < 0) ? -q : q;
  endfunction

  static function longint fold(bit [31:0] a);
    bit [31:0] shifted;
    shifted = a + 32'h4000_0000;
    return longint'(shifted[30:0]) - (longint'(1) <<< 30);
  endfunction

  // CORDIC in vectoring mode: magnitude (about 6.587 |T|) and angle in 2^-32 cycle
  function void cordic(longint i_value, longint q_value, output longint magnitude,
                       output bit [31:0] angle);
    longint x;
    longint y;
    longint xn;
    bit [31:0] z;
    if (i_value < 0) begin
      x = -4 * i_value;
      y = -4 * q_value;
      z = 32'h8000_0000;
    end else begin
      x = 4 * i_value;
      y = 4 * q_value;
      z = 32'h0;
    end
    for (int i = 0; i < CORDIC_STAGES; i++) begin
      if (y >= 0) begin
        xn = x + (y >>> i);
        y  = y - (x >>> i);
        z  = z + 32'(angle_table[i]);
      end else begin
        xn = x - (y >>> i);
        y  = y + (x >>> i);
        z  = z - 32'(angle_table[i]);
      end
      x = xn;
    end
    magnitude = x;
    angle = z;
  endfunction

  // One dump: the update to return and the loop results of the record
  function void process(dump_t d, output loop_upd_t upd, output loop_out_t lo);
    loop_word0_t             w0;
    loop_word1_t             w1;
    bit              [ 31:0] prof       [LOOP_PROFILE_WORDS];
    grd_loop_state_t         st;
    int unsigned             ch;
    longint                  tap_i      [              TAPS];
    longint                  tap_q      [              TAPS];
    longint                  mag        [              TAPS];
    bit              [ 31:0] theta0;
    int                      ns;
    longint                  t_i        [              TAPS];
    longint                  t_q        [              TAPS];
    longint                  e_p;
    longint                  e_f;
    longint                  d_code;
    longint                  d_sc;
    longint                  r_c;
    longint                  r_k;
    longint                  r_s;
    longint                  a_k;
    longint                  a_s;
    longint                  wide;
    longint                  ofs        [              TAPS];
    int unsigned             ratio;
    bit              [ 63:0] sc_pos;
    bit              [ 63:0] delta_bits;
    logic signed     [127:0] delta;
    logic signed     [127:0] nearest;
    logic signed     [127:0] rounded14;
    bit              [ 63:0] rho;
    longint                  delta_14;
    bit                      correction;
    bit                      jump;
    bit              [ 63:0] code_step;
    bit              [ 63:0] sc_step;
    bit                      spacing_en;
    longint                  spacing;
    bit                      vector;
    bit                      prev_valid;
    bit                      commit;
    bit                      handover;
    grd_lock_result_t        lock_result;
    bit              [ 63:0] code_ext;
    bit              [ 15:0] chips_ext;
    int                      fll_thr;
    int                      fll_count;
    longint                  alpha;
    longint                  beta;
    longint                  narrow;
    int                      step_log2;
    int                      bj_thr;

    unknown_state = 0;
    ch = d.ch;
    w0 = d.loop_cfg[0];
    w1 = d.loop_cfg[1];
    foreach (prof[w]) prof[w] = profile[w0.profile][w];
    fll_thr = int'(prof[LP_FLL][15:0]);
    fll_count = int'(prof[LP_FLL][23:16]);
    alpha = longint'(prof[LP_DE][15:0]);
    beta = longint'(prof[LP_DE][31:16]);
    narrow = longint'(prof[LP_SPACING][10:0]);
    step_log2 = int'(prof[LP_SPACING][18:16]);
    bj_thr = int'(prof[LP_BJ][7:0]);
    ratio = d.boc_ratio;
    vector = d.ctrl == CTRL_VECTOR;
    // A commit dump carries the old version, so no jump or correction is decided on it
    commit = d.flags[DFLAG_COMMIT];
    handover = 0;
    for (int j = 0; j < TAPS; j++) begin
      tap_i[j] = longint'($signed(d.taps[j][0]));
      tap_q[j] = longint'($signed(d.taps[j][1]));
      ofs[j]   = longint'($signed(d.tap_code_ofs[j]));
    end
    wide = (ofs[1] < 0) ? -ofs[1] : ofs[1];
    if (wide > 2047) wide = 2047;

    // 1. Loop state, initialized by FIRST, handed over on a changed tracking mode
    if (d.flags[DFLAG_FIRST]) begin
      st = fresh_state(w0.fll_pullin, d.track, wide);
    end else begin
      if (ch >= num_channels || !known[ch]) begin
        unknown_state = 1;
        st = fresh_state(0, TRACK_CONV, 0);
      end else begin
        st = state[ch];
      end
      if (d.track != st.track) begin
        handover = 1;
        hit($sformatf("track_%0d_to_%0d", st.track, d.track));
        // The SLL integrator starts at R times the DLL's, so the rate carries on
        if (d.track == TRACK_DE) begin
          st.v  = sat(longint'(ratio) * st.u, 48);
          st.f  = 0;
          st.sf = wide <<< 16;
        end
        if (d.track == TRACK_BJ) begin
          st.early = 0;
          st.late  = 0;
        end
        st.track = d.track;
      end
    end

    // 2. Magnitudes and the prompt angle
    for (int j = 0; j < TAPS; j++) begin
      bit [31:0] angle;
      cordic(tap_i[j], tap_q[j], mag[j], angle);
      if (j == 0) theta0 = angle;
    end

    // 3. Prescaling for the products
    ns = bitlen(mag[0]) - 17;
    if (ns < 0) ns = 0;
    if (ns > 0) hit("prescale");
    for (int j = 0; j < TAPS; j++) begin
      t_i[j] = sat(tap_i[j] >>> ns, 16);
      t_q[j] = sat(tap_q[j] >>> ns, 16);
    end

    // 4. Carrier discriminators
    e_p = fold(theta0) >>> 15;
    prev_valid = st.prev_valid;
    e_f = prev_valid ? (fold(theta0 - st.theta_prev) >>> 15) : 0;
    st.theta_prev = theta0;
    st.prev_valid = 1;

    // 5. Code and subcarrier discriminators
    d_code = 0;
    d_sc = 0;
    if (d.track == TRACK_DE && w0.four_point) begin
      longint a_i;
      longint a_q;
      longint b_i;
      longint b_q;
      longint power;
      power = t_i[0] * t_i[0] + t_q[0] * t_q[0];
      if (w0.norm) begin
        d_code = div((mag[1] + mag[2]) - (mag[3] + mag[4]), (mag[1] + mag[2]) + (mag[3] + mag[4]));
        d_sc   = div((mag[1] + mag[3]) - (mag[2] + mag[4]), (mag[1] + mag[3]) + (mag[2] + mag[4]));
      end else begin
        a_i = t_i[1] + t_i[2];
        a_q = t_q[1] + t_q[2];
        b_i = t_i[3] + t_i[4];
        b_q = t_q[3] + t_q[4];
        d_code = div((a_i - b_i) * t_i[0] + (a_q - b_q) * t_q[0], 2 * power);
        a_i = t_i[1] + t_i[3];
        a_q = t_q[1] + t_q[3];
        b_i = t_i[2] + t_i[4];
        b_q = t_q[2] + t_q[4];
        d_sc = div((a_i - b_i) * t_i[0] + (a_q - b_q) * t_q[0], 2 * power);
      end
    end else begin
      d_code = pair_disc(w0.norm, t_i, t_q, mag, 1, 2);
      if (d.track == TRACK_DE) d_sc = pair_disc(w0.norm, t_i, t_q, mag, 3, 4);
    end

    // 6. Carrier filter
    if (st.fll) begin
      st.w1 = sat(st.w1 + gain(prof[LP_KF0], e_f), 48);
      st.w2 = 0;
      r_c   = st.w1;
      if (!prev_valid) begin
        // The count is kept when there was no previous angle
      end else if ((e_f < 0 ? -e_f : e_f) <= fll_thr) begin
        if (st.lock_count < 255) st.lock_count++;
      end else begin
        st.lock_count = 0;
      end
      if (st.lock_count >= fll_count) begin
        st.fll = 0;
        hit("handover");
      end
    end else begin
      longint carried;
      carried = 0;
      if (w0.carr_order3) begin
        st.w2   = sat(st.w2 + gain(prof[LP_KP3], e_p) + gain(prof[LP_KF2], e_f), 48);
        carried = st.w2;
      end
      st.w1 = sat(st.w1 + carried + gain(prof[LP_KP2], e_p) + gain(prof[LP_KF1], e_f), 48);
      r_c   = sat(st.w1 + gain(prof[LP_KP1], e_p), 48);
    end

    // 7. Carrier aiding
    a_k = (r_c * longint'(w1.aid_code)) >>> (16 + int'(w1.aid_shift));
    a_s = sat(longint'(ratio) * a_k, 48);

    // 8. Code and subcarrier filters
    if (w0.code_order2) begin
      st.u = sat(st.u + gain(prof[LP_KD2], d_code), 48);
      r_k  = sat(a_k + st.u + gain(prof[LP_KD1], d_code), 48);
    end else begin
      r_k = sat(a_k + gain(prof[LP_KD1], d_code), 48);
    end
    if (d.track == TRACK_DE) begin
      if (w0.code_order2) begin
        st.v = sat(st.v + gain(prof[LP_KS2], d_sc), 48);
        r_s  = sat(a_s + st.v + gain(prof[LP_KS1], d_sc), 48);
      end else begin
        r_s = sat(a_s + gain(prof[LP_KS1], d_sc), 48);
      end
    end else begin
      r_s  = 0;
      st.v = 0;
    end

    // 9. Code and subcarrier difference against the epoch-extended code phase, range residual
    chips_ext = 16'(d.epoch * 32'(d.code_len) + 32'(d.code_chip));
    code_ext = {chips_ext, d.code_phase};
    sc_pos = {d.sc_count, d.sc_phase};
    delta_bits = sc_pos - 64'(ratio) * code_ext;
    delta = $signed({{64{delta_bits[63]}}, delta_bits});
    nearest = (delta + (128'sd1 <<< 47)) >>> 48;
    rho = (ratio > 0) ? 64'(delta - (nearest <<< 48)) : 64'h0;
    rounded14 = (delta + (128'sd1 <<< 33)) >>> 34;
    if (rounded14 > 32767) delta_14 = 32767;
    else if (rounded14 < -32768) delta_14 = -32768;
    else delta_14 = longint'(rounded14);

    // 10. DLL-to-SLL correction
    correction = 0;
    sc_step = '0;
    if (d.track == TRACK_DE) begin
      st.f = sat(st.f + (delta_14 - (st.f >>> 16)) * alpha, 32);
      if (w0.de_corr && !commit && ((st.f >>> 16) >= 8192 || (st.f >>> 16) <= -8192)) begin
        correction = 1;
        hit("correction");
        sc_step = -delta_bits;
        st.f = 0;
        st.sf = wide <<< 16;
      end
    end else begin
      st.f = 0;
    end

    // 11. Adaptive spacing
    spacing_en = 0;
    spacing = 0;
    if (d.track == TRACK_DE && w0.adapt) begin
      longint q;
      if (!correction) st.sf = st.sf + (narrow - (st.sf >>> 16)) * beta;
      q = st.sf >>> 16;
      if (q <= narrow) spacing = narrow;
      else spacing = narrow + (((q - narrow) >>> step_log2) <<< step_log2);
      spacing_en = 1;
      hit(spacing > narrow ? "spacing_wide" : "spacing_narrow");
    end

    // 12. Bump-jumping
    jump = 0;
    code_step = '0;
    if (d.track == TRACK_BJ) begin
      if (mag[3] > mag[0] && mag[3] >= mag[4]) begin
        if (st.early < 255) st.early++;
        if (st.late > 0) st.late--;
      end else if (mag[4] > mag[0]) begin
        if (st.late < 255) st.late++;
        if (st.early > 0) st.early--;
      end else begin
        if (st.early > 0) st.early--;
        if (st.late > 0) st.late--;
      end
      // A jump is clamped to the two-chip limit of a code step
      if (bj_thr != 0 && !commit && st.early >= bj_thr) begin
        jump = 1;
        code_step = 64'(clamp_step(ofs[3] <<< 40));
      end else if (bj_thr != 0 && !commit && st.late >= bj_thr) begin
        jump = 1;
        code_step = 64'(clamp_step(ofs[4] <<< 40));
      end
      if (jump) begin
        hit(st.early >= bj_thr ? "jump_early" : "jump_late");
        st.early = 0;
        st.late  = 0;
      end
    end else begin
      st.early = 0;
      st.late  = 0;
    end

    // 13. Control mode
    if (vector) begin
      st.w1 = 0;
      st.w2 = 0;
      st.u  = 0;
      st.v  = 0;
    end

    // 14. Update, record fields and the state written back
    upd = '0;
    upd.ch = d.ch;
    upd.cfg_ver = d.cfg_ver;
    upd.rate_en = 1;
    if (!vector) begin
      upd.carr_rate_loop = 48'(r_c);
      upd.code_rate_loop = 48'(r_k);
      upd.sc_rate_loop = 48'(r_s);
      upd.step_en = jump || correction;
      upd.code_step = code_step;
      upd.sc_step = sc_step;
    end
    upd.spacing_en = spacing_en;
    upd.spacing = SPACING_W'(spacing);

    lo = '0;
    lo.range = rho;
    lo.disc_code = DISC_W'(d_code);
    lo.disc_sc = DISC_W'(d_sc);
    lo.disc_pll = DISC_W'(e_p);
    lo.disc_fll = DISC_W'(e_f);
    lo.carr_rate_loop = 48'(r_c);
    lo.code_rate_loop = 48'(r_k);
    lo.sc_rate_loop = 48'(r_s);
    lo.angle = theta0;
    lo.sc_diff = 16'(delta_14);
    lo.sc_diff_filt = 32'(st.f);
    for (int j = 0; j < TAPS; j++) lo.mag[j] = CORDIC_W'(mag[j]);
    lo.code_step = code_step;
    lo.sc_step = sc_step;
    lo.bj_early = 8'(st.early);
    lo.bj_late = 8'(st.late);
    lo.spacing = upd.spacing;
    lo.spacing_filt = 32'(st.sf);
    lo.spacing_en = spacing_en;
    lo.jump = jump;
    lo.correction = correction;
    lo.fll_mode = st.fll;
    lo.vector = vector;
    lo.fll_count = 8'(st.lock_count);
    lo.prescale = 4'(ns);

    // Lock supervisor, after step 13; it may add a forced re-jump and a stop request
    lock.process(d, prof, lo, upd, lock_result);
    last_word0 = lock_result.word0;
    if (ch < num_channels) begin
      lock_status[ch] = lock_result.status;
      lock_sync[ch]   = lock_result.sync;
    end
    // A re-jump forced by the side taps in bump-jumping mode clears the jump counters
    if (lock_result.forced && d.track == TRACK_BJ) begin
      st.early = 0;
      st.late  = 0;
    end
    if (lock_result.forced) hit(d.track == TRACK_DE ? "lock_forced_de" : "lock_forced_bj");
    if (lock_result.stop_rejumps) hit("lock_stop_rejumps");
    if (lock_result.rejump && d.track == TRACK_DE) hit("lock_rejump_de");
    if (lock_result.loss) hit("lock_loss");
    if (lock_result.av_set) hit("lock_ambiguity_valid");
    if (lock_result.bit_sync_set) hit("lock_bit_sync");
    if (lock_result.word0[11]) hit("lock_code");
    if (lock_result.word0[10]) hit("lock_phase");
    if (lock_result.suspect) hit("lock_suspect");

    if (ch < num_channels) begin
      state[ch] = st;
      known[ch] = !unknown_state;
    end
  endfunction

  function longint clamp_step(longint step);
    if (step > (longint'(1) <<< 49) || step < -(longint'(1) <<< 49)) hit("jump_clamped");
    if (step > (longint'(1) <<< 49)) return longint'(1) <<< 49;
    if (step < -(longint'(1) <<< 49)) return -(longint'(1) <<< 49);
    return step;
  endfunction

  static function grd_loop_state_t fresh_state(bit fll, track_mode_e track, longint wide);
    grd_loop_state_t st;
    st.fll = fll;
    st.lock_count = 0;
    st.w1 = 0;
    st.w2 = 0;
    st.u = 0;
    st.v = 0;
    st.f = 0;
    st.sf = wide <<< 16;
    st.early = 0;
    st.late = 0;
    st.theta_prev = '0;
    st.prev_valid = 0;
    st.track = track;
    return st;
  endfunction

  // Early-minus-late pair in the dot (NORM clear) or envelope (NORM set) form
  function longint pair_disc(bit norm, longint t_i[TAPS], longint t_q[TAPS], longint mag[TAPS],
                             int early, int late);
    if (norm) return div(mag[early] - mag[late], mag[early] + mag[late]);
    return div(
        (t_i[early] - t_i[late]) * t_i[0] + (t_q[early] - t_q[late]) * t_q[0],
        t_i[0] * t_i[0] + t_q[0] * t_q[0]
    );
  endfunction

  // Completed record: the engine's dump with loop word 0 (lock supervisor and frequency lock) and
  // loop word 1 (discriminators) filled in, and the loop results
  static function dump_rec_t record(dump_t d, loop_out_t lo, bit [31:0] word0 = 32'h0);
    dump_rec_t rec;
    rec.dump = d;
    rec.dump.loop_word0 = word0;
    rec.dump.loop_word1 = {lo.disc_pll, lo.disc_code};
    rec.loop = lo;
    return rec;
  endfunction
endclass
