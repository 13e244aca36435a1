// Lock supervisor reference model: the last steps of the loop engine for one dump

localparam int LOCK_PROFILE_BJ = 13;
localparam int LOCK_PROFILE_LOCK0 = 14;
localparam int LOCK_PROFILE_LOCK1 = 15;
localparam int LOCK_BINS = 20;

// Lock state of one channel, kept beside the loop state
typedef struct {
  bit [63:0]   sp;
  bit [63:0]   sn;
  int unsigned pf;
  bit          pl;
  bit          cl;
  int unsigned lc;
  int unsigned flc_e;
  int unsigned flc_l;
  int unsigned rj;
  int unsigned ac;
  bit          av;
  int unsigned hist[LOCK_BINS];
  bit          bs;
  int unsigned br;
  bit          ss;
  int unsigned sq;
  int unsigned mf;
  bit          ms;
  int unsigned so;
  bit          sl;
  bit          pv;
  bit          ps;
  int unsigned pe;
  int unsigned po;
  track_mode_e track;
} grd_lock_state_t;

// What the supervisor decided for one dump
typedef struct {
  bit [31:0]   word0;
  bit [127:0]  beat;
  bit [31:0]   status;
  bit [31:0]   sync;
  int unsigned cn0;
  bit          stop;
  bit          loss;
  bit          stop_rejumps;
  bit          false_lock;
  bit          rejump;
  bit          forced;
  bit          cleared;
  bit          suspect;
  bit          av_set;
  bit          win;
  bit          bit_sync_set;
  bit          sym_armed;
  bit          sym_counted;
  bit          misfit;
  bit          slip;
  bit          sym_sync_set;
} grd_lock_result_t;

class grd_lock_model;
  int unsigned            num_channels;
  grd_lock_state_t        state         [];
  bit                     known         [];
  bit              [31:0] lock_status   [];
  bit              [31:0] lock_sync     [];
  int unsigned            log_table     [256];
  // Set by process() for a channel that has had no FIRST dump since reset
  bit                     unknown_state;

  function new(int unsigned num_channels);
    this.num_channels = num_channels;
    state = new[num_channels];
    known = new[num_channels];
    lock_status = new[num_channels];
    lock_sync = new[num_channels];
    build_log_table();
    reset();
  endfunction

  // LOG2T[f] = round(256 log2(1 + f / 256))
  function void build_log_table();
    int unsigned expected_head[10] = '{0, 1, 3, 4, 6, 7, 9, 10, 11, 13};
    foreach (log_table[f]) begin
      real exact;
      exact = 256.0 * $ln(1.0 + real'(f) / 256.0) / $ln(2.0);
      // LOG2T[32] = 43.5008 is the nearest to a half, well clear of the error of $ln
      if (exact - $floor(exact) > 0.49999 && exact - $floor(exact) < 0.50001)
        $fatal(1, "lock model: LOG2T[%0d] = %f is too close to a half", f, exact);
      log_table[f] = int'($floor(exact + 0.5));
    end
    foreach (expected_head[f])
    if (log_table[f] != expected_head[f])
      $fatal(
          1,
          "lock model: LOG2T[%0d] = %0d, the specification lists %0d",
          f,
          log_table[f],
          expected_head[f]
      );
    if (log_table[255] != 255) $fatal(1, "lock model: LOG2T[255] = %0d", log_table[255]);
  endfunction

  function void reset();
    foreach (state[c]) begin
      state[c] = fresh();
      known[c] = 0;
      lock_status[c] = '0;
      lock_sync[c] = '0;
    end
    unknown_state = 0;
  endfunction

  static function grd_lock_state_t fresh();
    grd_lock_state_t s;
    s.sp = 0;
    s.sn = 0;
    s.pf = 0;
    s.pl = 0;
    s.cl = 0;
    s.lc = 0;
    s.flc_e = 0;
    s.flc_l = 0;
    s.rj = 0;
    s.ac = 0;
    s.av = 0;
    foreach (s.hist[b]) s.hist[b] = 0;
    s.bs = 0;
    s.br = 0;
    s.ss = 0;
    s.sq = 0;
    s.mf = 0;
    s.ms = 0;
    s.so = 0;
    s.sl = 0;
    s.pv = 0;
    s.ps = 0;
    s.pe = 0;
    s.po = 0;
    s.track = TRACK_CONV;
    return s;
  endfunction

  static function int bitlen(bit [64:0] x);
    for (int b = 64; b >= 0; b--) if (x[b]) return b + 1;
    return 0;
  endfunction

  // lg(x) = 256 e + LOG2T[f] for x >= 1, in units of 2^-8 octave
  function int unsigned lg(bit [64:0] x);
    int e;
    bit [72:0] scaled;
    e = bitlen(x) - 1;
    scaled = ({8'h0, x} << 8) >> e;
    return 256 * e + log_table[int'(scaled[8:0])-256];
  endfunction

  static function longint sat16(longint x);
    if (x > 32767) return 32767;
    if (x < -32768) return -32768;
    return x;
  endfunction

  static function longint clamp_step(longint step);
    if (step > (longint'(1) << 49)) return longint'(1) << 49;
    if (step < -(longint'(1) << 49)) return -(longint'(1) << 49);
    return step;
  endfunction

  // One dump. lo and upd hold the loop engine's results on entry and the changed ones on exit.
  function void process(dump_t d, bit [31:0] prof[LOOP_PROFILE_WORDS], ref loop_out_t lo,
                        ref loop_upd_t upd, output grd_lock_result_t res);
    grd_lock_state_t s;
    int unsigned ch;
    bit first;
    bit handover;
    bit [31:0] lock0;
    bit [31:0] lock1;
    bit [31:0] cfg2;
    bit [31:0] cfg3;
    int unsigned k;
    int unsigned kp;
    int unsigned pl_on;
    int unsigned pl_off;
    int unsigned confirm;
    int unsigned cl_on;
    int unsigned cl_off;
    int unsigned fl_thr;
    int unsigned rj_limit;
    int unsigned bj_thr;
    longint cn0_ofs;
    int unsigned bit_len;
    int unsigned bit_count;
    int unsigned loss_limit;
    int unsigned fl_ratio;
    int unsigned fl_skew;
    int unsigned ns;
    longint p_i;
    longint p_q;
    longint n_i;
    longint n_q;
    bit [64:0] power;
    bit [64:0] noise;
    logic signed [66:0] diff;
    int unsigned lg_sn;
    int unsigned lg_d;
    longint dlog;
    longint cn0;
    int unsigned m;
    longint e_p;
    longint p2;
    longint in_phase[TAPS];
    longint sum_early;
    longint sum_late;
    bit hit_early;
    bit hit_late;
    int unsigned flc_max;
    bit win;
    int side;
    bit side_detected;
    bit side_suspect;
    bit watched;
    bit forced;
    bit detected;
    bit suspect;
    bit stop_rejumps;
    bit loss;
    bit rejump;
    bit cleared;
    bit av_set;
    bit bit_sync_set;
    int unsigned sym_count;
    int unsigned ovl_len;
    int unsigned sym_start;
    bit sym_armed;
    bit sym_counted;
    bit misfit;
    bit slip;
    bit sym_sync_set;
    bit sign;
    int unsigned boc_ratio;
    bit commit;
    bit host_step;
    bit short_dump;

    ch = d.ch;
    first = d.flags[DFLAG_FIRST];
    commit = d.flags[DFLAG_COMMIT];
    host_step = d.flags[DFLAG_HOST_STEP];
    short_dump = d.flags[DFLAG_SHORT];
    boc_ratio = d.boc_ratio;
    unknown_state = ch >= num_channels || (!first && !known[ch]);
    s = (first || ch >= num_channels) ? fresh() : state[ch];
    handover = !first && d.track != s.track;
    if (handover) begin
      s.flc_e = 0;
      s.flc_l = 0;
      s.rj = 0;
      s.ac = 0;
      s.av = 0;
    end
    s.track = d.track;

    // Fields
    lock0 = prof[LOCK_PROFILE_LOCK0];
    lock1 = prof[LOCK_PROFILE_LOCK1];
    bj_thr = prof[LOCK_PROFILE_BJ][7:0];
    cfg2 = d.loop_cfg[2];
    cfg3 = d.loop_cfg[3];
    k = (lock0[3:0] > 10) ? 10 : lock0[3:0];
    kp = (lock0[7:4] > 8) ? 8 : lock0[7:4];
    pl_on = lock0[15:8];
    pl_off = lock0[23:16];
    confirm = lock0[31:24];
    cl_on = lock1[7:0];
    cl_off = lock1[15:8];
    fl_thr = lock1[23:16];
    rj_limit = lock1[27:24];
    cn0_ofs = longint'($signed(cfg2[11:0]));
    bit_len = cfg2[16:12];
    bit_count = cfg2[22:17];
    loss_limit = cfg2[31:24];
    fl_ratio = cfg3[7:0];
    sym_count = cfg3[15:8];
    fl_skew = cfg3[23:16];
    ovl_len = d.ovl_len;

    // C/N0 averages
    ns = lo.prescale;
    p_i = sat16(longint'($signed(d.taps[0][0])) >>> ns);
    p_q = sat16(longint'($signed(d.taps[0][1])) >>> ns);
    n_i = sat16(longint'($signed(d.taps[7][0])) >>> ns);
    n_q = sat16(longint'($signed(d.taps[7][1])) >>> ns);
    power = 65'(p_i * p_i + p_q * p_q) << (2 * ns);
    noise = 65'(n_i * n_i + n_q * n_q) << (2 * ns);
    s.sp = 64'({1'b0, s.sp} - ({1'b0, s.sp} >> k) + power);
    s.sn = 64'({1'b0, s.sn} - ({1'b0, s.sn} >> k) + noise);

    // C/N0
    diff = $signed({3'b000, s.sp}) - $signed({3'b000, s.sn});
    lg_sn = (s.sn == 0) ? 0 : lg({1'b0, s.sn});
    lg_d = (diff <= 0) ? 0 : lg(65'(diff));
    if (s.sn == 0 || diff <= 0) begin
      dlog = 0;
      cn0  = 0;
    end else begin
      dlog = longint'(lg_d) - longint'(lg_sn);
      cn0  = ((7706 * dlog + 32768) >>> 16) + cn0_ofs;
      if (cn0 < 0) cn0 = 0;
      if (cn0 > 1023) cn0 = 1023;
    end

    // Phase lock
    e_p = longint'($signed(lo.disc_pll));
    s.pf = s.pf - (s.pf >> kp) + int'((e_p < 0) ? -e_p : e_p);
    m = s.pf >> (kp + 8);
    if (lo.fll_mode) s.pl = 0;
    else if (!s.pl && m <= pl_on) s.pl = 1;
    else if (s.pl && m > pl_off) s.pl = 0;

    // Code lock and loss of lock
    if (!s.cl && cn0 >= 10 * cl_on) s.cl = 1;
    else if (s.cl && cn0 < 10 * cl_off) s.cl = 0;
    s.lc = s.cl ? 0 : ((s.lc + 1 > 4095) ? 4095 : s.lc + 1);
    loss = loss_limit != 0 && s.lc >= 16 * loss_limit;

    // False-lock monitor: taps 5 and 6 on the two sides of the prompt, with taps 3 and 4 beside
    // them in bump-jumping mode, each in phase with the prompt
    detected = 0;
    suspect = 0;
    win = 1;
    side = 5;
    side_detected = 0;
    side_suspect = 0;
    if (d.track == TRACK_DE || d.track == TRACK_BJ) begin
      p2 = p_i * p_i + p_q * p_q;
      for (int j = 3; j <= 6; j++) begin
        longint t_i;
        longint t_q;
        t_i = sat16(longint'($signed(d.taps[j][0])) >>> ns);
        t_q = sat16(longint'($signed(d.taps[j][1])) >>> ns);
        in_phase[j] = t_i * p_i + t_q * p_q;
        if (in_phase[j] < 0) in_phase[j] = -in_phase[j];
      end
      sum_early = in_phase[5];
      sum_late = in_phase[6];
      hit_early = 64 * in_phase[5] > longint'(fl_ratio) * p2;
      hit_late = 64 * in_phase[6] > longint'(fl_ratio) * p2;
      if (d.track == TRACK_BJ) begin
        sum_early += in_phase[3];
        sum_late += in_phase[4];
        if (64 * in_phase[3] > longint'(fl_ratio) * p2) hit_early = 1;
        if (64 * in_phase[4] > longint'(fl_ratio) * p2) hit_late = 1;
      end
      if (fl_skew != 0 && 64 * (sum_early - sum_late) > longint'(fl_skew) * p2) hit_early = 1;
      if (fl_skew != 0 && 64 * (sum_late - sum_early) > longint'(fl_skew) * p2) hit_late = 1;
      s.flc_e = hit_early ? ((s.flc_e < 255) ? s.flc_e + 1 : 255) : ((s.flc_e > 0) ? s.flc_e - 1 : 0);
      s.flc_l = hit_late ? ((s.flc_l < 255) ? s.flc_l + 1 : 255) : ((s.flc_l > 0) ? s.flc_l - 1 : 0);
      flc_max = (s.flc_e > s.flc_l) ? s.flc_e : s.flc_l;
      side_detected = fl_thr != 0 && flc_max >= fl_thr && !commit && !lo.correction && !lo.jump;
      side_suspect = fl_thr != 0 && flc_max >= ((fl_thr + 1) >> 1);
      side = (s.flc_e >= s.flc_l) ? 5 : 6;
      win = !hit_early && !hit_late && s.cl;
    end else begin
      s.flc_e = 0;
      s.flc_l = 0;
    end
    case (d.track)
      TRACK_DE: begin
        // The dump wins only while code and subcarrier agree within a quarter sub-chip
        detected = side_detected;
        suspect  = side_suspect;
        if (!($signed(lo.sc_diff) < 4096 && $signed(lo.sc_diff) > -4096)) win = 0;
      end
      TRACK_BJ: begin
        detected = lo.jump || side_detected;
        suspect = lo.jump || side_suspect || (bj_thr != 0 && (lo.bj_early >= ((bj_thr + 1) >> 1) ||
                                                            lo.bj_late >= ((bj_thr + 1) >> 1)));
      end
      default: ;
    endcase

    // Re-jump and stop. A jump of step 12 is its own re-jump; the monitor forces one.
    stop_rejumps = 0;
    rejump = 0;
    if (detected) begin
      if (rj_limit != 0 && s.rj >= rj_limit) begin
        stop_rejumps = 1;
      end else begin
        rejump  = 1;
        s.rj    = (s.rj < 15) ? s.rj + 1 : 15;
        s.flc_e = 0;
        s.flc_l = 0;
      end
    end
    forced = rejump && side_detected;
    if (forced) begin
      longint c;
      c = clamp_step(longint'($signed(d.tap_code_ofs[side])) <<< 40);
      lo.code_step = 64'(c);
      if (d.track == TRACK_DE) begin
        lo.sc_step = 64'(boc_ratio) * 64'(c);
      end else begin
        lo.sc_step  = '0;
        lo.bj_early = '0;
        lo.bj_late  = '0;
      end
      if (d.ctrl != CTRL_VECTOR) begin
        upd.step_en   = 1;
        upd.carr_step = '0;
        upd.code_step = lo.code_step;
        upd.sc_step   = lo.sc_step;
      end
    end
    if (stop_rejumps || loss) upd.stop = 1;

    // Ambiguity, watched on the monitor's evidence in the BOC tracking modes and on BPSK
    watched = ((d.track == TRACK_DE || d.track == TRACK_BJ) && fl_thr != 0) ||
        (d.track == TRACK_CONV && boc_ratio == 0);
    cleared = first || handover || host_step || lo.jump || lo.correction || rejump || suspect;
    av_set  = 0;
    if (cleared || !watched) begin
      s.av = 0;
      s.ac = 0;
    end else begin
      if (win) s.ac = (s.ac < 1023) ? s.ac + 1 : 1023;
      else s.ac = (s.ac > 0) ? s.ac - 1 : 0;
      if (!s.av && s.ac >= 4 * confirm) begin
        s.av   = 1;
        av_set = 1;
        s.rj   = 0;
      end
    end

    // Bit synchronization, held off while the symbol search is armed
    sign = d.taps[0][0][ACC_W-1];
    sym_armed = sym_count != 0 && d.ovl_en && ovl_len >= 2;
    bit_sync_set = 0;
    if (bit_len >= 2 && bit_len <= 20 && !sym_armed && !s.bs && s.pv && !first && !short_dump &&
        d.epoch[7:0] == 8'(s.pe + 1) && s.po < bit_len && s.pl) begin
      if (sign != s.ps) begin
        s.hist[s.po] = (s.hist[s.po] < 63) ? s.hist[s.po] + 1 : 63;
        if (bit_count != 0 && s.hist[s.po] >= bit_count) begin
          s.bs = 1;
          s.br = s.po;
          bit_sync_set = 1;
        end
      end
    end

    // Symbol synchronization. B is the overlay index wiped with chip 0.
    sym_start = 0;
    if (ovl_len != 0) sym_start = (ovl_len - int'(d.ovl_offset) % ovl_len) % ovl_len;
    sym_counted = sym_armed && !s.ss && s.pv && !first && !short_dump &&
        d.epoch[7:0] == 8'(s.pe + 1) && s.pl;
    if (sym_counted && s.po == sym_start) s.ms = 0;
    misfit = sym_counted && sign != s.ps && s.po != sym_start;
    slip = 0;
    sym_sync_set = 0;
    if (misfit) begin
      s.sq = 0;
      if (!s.ms) begin
        s.mf = (s.mf < 2) ? s.mf + 1 : 2;
        s.ms = 1;
      end
      if (s.mf == 2 && !commit) begin
        slip = 1;
        s.so = (s.so + 1 >= ovl_len) ? 0 : (s.so + 1) % (1 << OVL_IDX_W);
        s.mf = 0;
        s.ms = 0;
      end
    end else if (sym_counted) begin
      s.sq = (s.sq + 1) % (1 << 23);
      if (s.sq >= ovl_len) s.mf = 0;
      if (s.sq >= sym_count * ovl_len) begin
        s.ss = 1;
        s.bs = 1;
        s.br = sym_start % (1 << OVL_IDX_W);
        sym_sync_set = 1;
      end
    end
    if (slip) upd.slip = 1;

    // Reference for the next dump; the two dumps around a slip are not used
    s.pv = !short_dump && !slip && !s.sl;
    s.sl = slip;
    s.ps = sign;
    s.pe = d.epoch[7:0];
    s.po = d.ovl_idx;

    // Results
    res.cn0 = int'(cn0);
    res.stop = stop_rejumps || loss;
    res.loss = loss;
    res.stop_rejumps = stop_rejumps;
    res.false_lock = detected;
    res.rejump = rejump;
    res.forced = forced;
    res.cleared = cleared;
    res.suspect = suspect;
    res.av_set = av_set;
    res.win = win;
    res.bit_sync_set = bit_sync_set;
    res.sym_armed = sym_armed;
    res.sym_counted = sym_counted;
    res.misfit = misfit;
    res.slip = slip;
    res.sym_sync_set = sym_sync_set;
    res.word0 = {slip, s.ss, 14'(s.so), s.bs, suspect, s.av, !lo.fll_mode, s.cl, s.pl, 10'(cn0)};
    res.beat = '0;
    res.beat[23:0] = 24'(s.pf);
    res.beat[31:24] = 8'(s.flc_e);
    res.beat[35:32] = 4'(s.rj);
    res.beat[47:36] = 12'(s.lc);
    res.beat[57:48] = 10'(s.ac);
    res.beat[59:58] = 2'(s.mf);
    res.beat[60] = s.ms;
    res.beat[70:64] = {forced, win, cleared, rejump, detected, loss, res.stop};
    res.beat[79:72] = 8'(s.flc_l);
    res.beat[95:80] = 16'(lg_sn);
    res.beat[111:96] = 16'(lg_d);
    res.beat[125:112] = 14'(s.br);
    res.status = {2'b00, slip, s.ss, rejump, stop_rejumps, loss, 4'(s.rj), 5'b0, res.word0[15:0]};
    res.sync = {2'(s.mf), 14'(s.so), s.ss, s.bs, 14'(s.br)};
    lo.lock_beat = res.beat;
    if (ch < num_channels) begin
      state[ch] = s;
      known[ch] = 1;
      lock_status[ch] = res.status;
      lock_sync[ch] = res.sync;
    end
  endfunction

  // LOCK_STATUS at 0x0C00 + 4 c
  function bit [31:0] status_read(int unsigned ch);
    return (ch < num_channels) ? lock_status[ch] : 32'h0;
  endfunction

  // LOCK_SYNC at 0x0E00 + 4 c
  function bit [31:0] sync_read(int unsigned ch);
    return (ch < num_channels) ? lock_sync[ch] : 32'h0;
  endfunction
endclass
