// Dump record layout and record-ring pointer rules

typedef bit [AXI_DATA_W-1:0] grd_beat_t;

// Dump record fields as they appear in memory
class grd_dump_rec;
  bit [63:0] index;
  bit [31:0] epoch;
  bit [6:0]  ch;
  bit [7:0]  flags;
  bit [1:0]  cfg_ver;
  bit [1:0]  track;
  bit [1:0]  ctrl;
  bit [23:0] tap_i[TAPS];
  bit [23:0] tap_q[TAPS];
  bit [61:0] code_phase;
  bit [47:0] carr_phase;
  bit [15:0] sc_count;
  bit [31:0] carr_cycles;
  bit [13:0] ovl_idx;
  bit [47:0] sc_phase;
  bit [31:0] loop_word0;
  bit [47:0] carr_rate;
  bit [47:0] code_rate;
  bit [31:0] loop_word1;
  // Loop engine results, beats 8 to 14
  loop_out_t loop;
  // Nonzero bits in fields the table leaves unused
  bit        reserved_set;

  static function bit [31:0] sext24(bit [23:0] value);
    return {{8{value[23]}}, value};
  endfunction

  function void pack(output grd_beat_t beats[DUMP_BEATS]);
    foreach (beats[b]) beats[b] = '0;
    beats[0][63:0] = index;
    beats[0][95:64] = epoch;
    beats[0][102:96] = ch;
    beats[0][111:104] = flags;
    beats[0][113:112] = cfg_ver;
    beats[0][115:114] = track;
    beats[0][117:116] = ctrl;
    for (int j = 0; j < TAPS; j++) begin
      if (j % 2 == 0) begin
        beats[1 + j / 2][31:0] = sext24(tap_i[j]);
        beats[1 + j / 2][63:32] = sext24(tap_q[j]);
      end else begin
        beats[1 + j / 2][95:64] = sext24(tap_i[j]);
        beats[1 + j / 2][127:96] = sext24(tap_q[j]);
      end
    end
    beats[5][61:0] = code_phase;
    beats[5][111:64] = carr_phase;
    beats[5][127:112] = sc_count;
    beats[6][31:0] = carr_cycles;
    beats[6][45:32] = ovl_idx;
    beats[6][95:48] = sc_phase;
    beats[6][127:96] = loop_word0;
    beats[7][47:0] = carr_rate;
    beats[7][95:48] = code_rate;
    beats[7][127:96] = loop_word1;
    beats[8][63:0] = loop.range;
    beats[8][79:64] = loop.disc_code;
    beats[8][95:80] = loop.disc_sc;
    beats[8][111:96] = loop.disc_pll;
    beats[8][127:112] = loop.disc_fll;
    beats[9][47:0] = loop.carr_rate_loop;
    beats[9][95:48] = loop.code_rate_loop;
    beats[9][127:96] = loop.angle;
    beats[10][47:0] = loop.sc_rate_loop;
    beats[10][63:48] = loop.sc_diff;
    beats[10][95:64] = loop.sc_diff_filt;
    beats[10][123:96] = loop.mag[0];
    beats[10][127:124] = loop.prescale;
    beats[11][63:0] = loop.code_step;
    beats[11][127:64] = loop.sc_step;
    for (int j = 1; j < TAPS; j++) beats[11 + (j + 3) / 4][32*((j+3)%4)+:CORDIC_W] = loop.mag[j];
    beats[13][103:96] = loop.bj_early;
    beats[13][111:104] = loop.bj_late;
    beats[13][119:112] = loop.fll_count;
    beats[13][124:120] = {loop.vector, loop.spacing_en, loop.correction, loop.jump, loop.fll_mode};
    beats[14][10:0] = loop.spacing;
    beats[14][63:32] = loop.spacing_filt;
    beats[15] = loop.lock_beat;
  endfunction

  // Unpack a record; sign extensions and unused bits are checked by a repack
  function void unpack(const ref grd_beat_t beats[DUMP_BEATS]);
    grd_beat_t again[DUMP_BEATS];
    index = beats[0][63:0];
    epoch = beats[0][95:64];
    ch = beats[0][102:96];
    flags = beats[0][111:104];
    cfg_ver = beats[0][113:112];
    track = beats[0][115:114];
    ctrl = beats[0][117:116];
    for (int j = 0; j < TAPS; j++) begin
      if (j % 2 == 0) begin
        tap_i[j] = beats[1 + j / 2][23:0];
        tap_q[j] = beats[1 + j / 2][55:32];
      end else begin
        tap_i[j] = beats[1 + j / 2][87:64];
        tap_q[j] = beats[1 + j / 2][119:96];
      end
    end
    code_phase = beats[5][61:0];
    carr_phase = beats[5][111:64];
    sc_count = beats[5][127:112];
    carr_cycles = beats[6][31:0];
    ovl_idx = beats[6][45:32];
    sc_phase = beats[6][95:48];
    loop_word0 = beats[6][127:96];
    carr_rate = beats[7][47:0];
    code_rate = beats[7][95:48];
    loop_word1 = beats[7][127:96];
    loop = '0;
    loop.range = beats[8][63:0];
    loop.disc_code = beats[8][79:64];
    loop.disc_sc = beats[8][95:80];
    loop.disc_pll = beats[8][111:96];
    loop.disc_fll = beats[8][127:112];
    loop.carr_rate_loop = beats[9][47:0];
    loop.code_rate_loop = beats[9][95:48];
    loop.angle = beats[9][127:96];
    loop.sc_rate_loop = beats[10][47:0];
    loop.sc_diff = beats[10][63:48];
    loop.sc_diff_filt = beats[10][95:64];
    loop.mag[0] = beats[10][123:96];
    loop.prescale = beats[10][127:124];
    loop.code_step = beats[11][63:0];
    loop.sc_step = beats[11][127:64];
    for (int j = 1; j < TAPS; j++) loop.mag[j] = beats[11 + (j + 3) / 4][32*((j+3)%4)+:CORDIC_W];
    loop.bj_early = beats[13][103:96];
    loop.bj_late = beats[13][111:104];
    loop.fll_count = beats[13][119:112];
    {loop.vector, loop.spacing_en, loop.correction, loop.jump, loop.fll_mode} = beats[13][124:120];
    loop.spacing = beats[14][10:0];
    loop.spacing_filt = beats[14][63:32];
    loop.lock_beat = beats[15];
    pack(again);
    reserved_set = 0;
    foreach (again[b]) if (again[b] != beats[b]) reserved_set = 1;
  endfunction

  // Engine fields of a dump, loop fields zero
  function void from_dump(dump_t d);
    index = d.index;
    epoch = d.epoch;
    ch = d.ch;
    flags = d.flags;
    cfg_ver = d.cfg_ver;
    track = d.track;
    ctrl = d.ctrl;
    for (int j = 0; j < TAPS; j++) begin
      tap_i[j] = d.taps[j][0];
      tap_q[j] = d.taps[j][1];
    end
    code_phase = {d.code_chip, d.code_phase};
    carr_phase = d.carr_phase;
    sc_count = d.sc_count;
    carr_cycles = d.carr_cycles;
    ovl_idx = d.ovl_idx;
    sc_phase = d.sc_phase;
    loop_word0 = d.loop_word0;
    carr_rate = d.carr_rate;
    code_rate = d.code_rate;
    loop_word1 = d.loop_word1;
    loop = '0;
    reserved_set = 0;
  endfunction

  // Completed record, whose dump already carries both loop words
  function void from_rec(dump_rec_t r);
    from_dump(r.dump);
    loop = r.loop;
  endfunction

  // Field-by-field comparison; returns the differing fields
  function string diff(grd_dump_rec other);
    string s;
    s = "";
    if (index != other.index) s = {s, $sformatf(" index %0d/%0d", index, other.index)};
    if (epoch != other.epoch) s = {s, $sformatf(" epoch %0d/%0d", epoch, other.epoch)};
    if (ch != other.ch) s = {s, $sformatf(" ch %0d/%0d", ch, other.ch)};
    if (flags != other.flags) s = {s, $sformatf(" flags %h/%h", flags, other.flags)};
    if (cfg_ver != other.cfg_ver) s = {s, $sformatf(" ver %0d/%0d", cfg_ver, other.cfg_ver)};
    if (track != other.track) s = {s, $sformatf(" track %0d/%0d", track, other.track)};
    if (ctrl != other.ctrl) s = {s, $sformatf(" ctrl %0d/%0d", ctrl, other.ctrl)};
    for (int j = 0; j < TAPS; j++) begin
      if (tap_i[j] != other.tap_i[j] || tap_q[j] != other.tap_q[j])
        s = {s, $sformatf(" tap%0d %0d,%0d/%0d,%0d", j, $signed(tap_i[j]), $signed(tap_q[j]),
                          $signed(other.tap_i[j]), $signed(other.tap_q[j]))};
    end
    if (code_phase != other.code_phase) s = {s, $sformatf(" code %h/%h", code_phase, other.code_phase)};
    if (carr_phase != other.carr_phase) s = {s, $sformatf(" carr %h/%h", carr_phase, other.carr_phase)};
    if (carr_cycles != other.carr_cycles)
      s = {s, $sformatf(" cycles %0d/%0d", carr_cycles, other.carr_cycles)};
    if (sc_count != other.sc_count || sc_phase != other.sc_phase)
      s = {s, $sformatf(" sc %h.%h/%h.%h", sc_count, sc_phase, other.sc_count, other.sc_phase)};
    if (ovl_idx != other.ovl_idx) s = {s, $sformatf(" ovl %0d/%0d", ovl_idx, other.ovl_idx)};
    if (carr_rate != other.carr_rate) s = {s, $sformatf(" carr_rate %h/%h", carr_rate, other.carr_rate)};
    if (code_rate != other.code_rate) s = {s, $sformatf(" code_rate %h/%h", code_rate, other.code_rate)};
    if (loop_word0 != other.loop_word0 || loop_word1 != other.loop_word1)
      s = {s, $sformatf(" loop %h,%h/%h,%h", loop_word0, loop_word1, other.loop_word0, other.loop_word1)};
    s = {s, loop_diff(loop, other.loop)};
    if (reserved_set || other.reserved_set) s = {s, " reserved bits set"};
    return s;
  endfunction

  static function string loop_diff(loop_out_t a, loop_out_t b);
    string s;
    s = "";
    if (a.range != b.range) s = {s, $sformatf(" rho %h/%h", a.range, b.range)};
    if (a.disc_code != b.disc_code || a.disc_sc != b.disc_sc)
      s = {s, $sformatf(" D_code,D_sc %0d,%0d/%0d,%0d", a.disc_code, a.disc_sc, b.disc_code, b.disc_sc)};
    if (a.disc_pll != b.disc_pll || a.disc_fll != b.disc_fll)
      s = {s, $sformatf(" e_p,e_f %0d,%0d/%0d,%0d", a.disc_pll, a.disc_fll, b.disc_pll, b.disc_fll)};
    if (a.carr_rate_loop != b.carr_rate_loop) s = {s, $sformatf(" r_c %h/%h", a.carr_rate_loop, b.carr_rate_loop)};
    if (a.code_rate_loop != b.code_rate_loop) s = {s, $sformatf(" r_k %h/%h", a.code_rate_loop, b.code_rate_loop)};
    if (a.sc_rate_loop != b.sc_rate_loop) s = {s, $sformatf(" r_s %h/%h", a.sc_rate_loop, b.sc_rate_loop)};
    if (a.angle != b.angle) s = {s, $sformatf(" theta0 %h/%h", a.angle, b.angle)};
    if (a.sc_diff != b.sc_diff || a.sc_diff_filt != b.sc_diff_filt)
      s = {s, $sformatf(" delta_14,F %0d,%0d/%0d,%0d", a.sc_diff, a.sc_diff_filt, b.sc_diff, b.sc_diff_filt)};
    for (int j = 0; j < TAPS; j++)
      if (a.mag[j] != b.mag[j]) s = {s, $sformatf(" M_%0d %0d/%0d", j, a.mag[j], b.mag[j])};
    if (a.prescale != b.prescale) s = {s, $sformatf(" ns %0d/%0d", a.prescale, b.prescale)};
    if (a.code_step != b.code_step || a.sc_step != b.sc_step)
      s = {s, $sformatf(" steps %h,%h/%h,%h", a.code_step, a.sc_step, b.code_step, b.sc_step)};
    if (a.bj_early != b.bj_early || a.bj_late != b.bj_late)
      s = {s, $sformatf(" jump counters %0d,%0d/%0d,%0d", a.bj_early, a.bj_late, b.bj_early, b.bj_late)};
    if (a.fll_count != b.fll_count) s = {s, $sformatf(" lock count %0d/%0d", a.fll_count, b.fll_count)};
    if ({a.vector, a.spacing_en, a.correction, a.jump, a.fll_mode} !=
        {b.vector, b.spacing_en, b.correction, b.jump, b.fll_mode})
      s = {s, $sformatf(" loop flags %b/%b", {a.vector, a.spacing_en, a.correction, a.jump, a.fll_mode},
                        {b.vector, b.spacing_en, b.correction, b.jump, b.fll_mode})};
    if (a.spacing != b.spacing || a.spacing_filt != b.spacing_filt)
      s = {s, $sformatf(" spacing,SF %0d,%h/%0d,%h", a.spacing, a.spacing_filt, b.spacing, b.spacing_filt)};
    if (a.lock_beat != b.lock_beat) s = {s, $sformatf(" lock beat %h/%h", a.lock_beat, b.lock_beat)};
    return s;
  endfunction

  function string show();
    return $sformatf("ch %0d n %0d epoch %0d flags %h ver %0d code %h carr %0d.%h P %0d,%0d",
                     ch, index, epoch, flags, cfg_ver, code_phase, $signed(carr_cycles), carr_phase,
                     $signed(tap_i[2]), $signed(tap_q[2]));
  endfunction
endclass

// Record ring: base, size, pointers and the full and error rules
class grd_ring_model;
  int unsigned     ring;
  int unsigned     rec_bytes;
  bit              enable;
  bit [31:0]       base;
  int unsigned     size_log2;
  longint unsigned wptr;
  longint unsigned rptr;
  int unsigned     thresh;
  int unsigned     drops;
  bit              error;
  bit [1:0]        last_resp;

  function new(int unsigned ring, int unsigned rec_bytes);
    this.ring = ring;
    this.rec_bytes = rec_bytes;
    enable = 0;
    base = 0;
    size_log2 = 12;
    wptr = 0;
    rptr = 0;
    thresh = 0;
    drops = 0;
    error = 0;
    last_resp = 0;
  endfunction

  function longint unsigned size();
    return longint'(1) << size_log2;
  endfunction

  function longint unsigned fill(longint unsigned write_ptr);
    return (write_ptr - rptr) & (size() - 1);
  endfunction

  // Full when one more record would make the pointers equal
  function bit full_at(longint unsigned write_ptr);
    return ((write_ptr + rec_bytes) & (size() - 1)) == rptr;
  endfunction

  function longint unsigned next(longint unsigned ptr);
    return (ptr + rec_bytes) & (size() - 1);
  endfunction

  function bit [31:0] addr_of(longint unsigned ptr);
    return base + 32'(ptr);
  endfunction

  function bit thresh_hit(longint unsigned write_ptr);
    return thresh != 0 && fill(write_ptr) >= thresh;
  endfunction
endclass

// Measurement record fields as they appear in memory
class grd_meas_rec;
  bit [63:0] tic;
  bit [31:0] tic_count;
  bit [6:0]  ch;
  bit [7:0]  flags;
  bit [2:0]  reason;
  bit [1:0]  cfg_ver;
  bit [1:0]  track;
  bit [61:0] code_phase;
  bit [31:0] epoch;
  bit [13:0] ovl_idx;
  bit [15:0] sc_count;
  bit [47:0] carr_phase;
  bit [31:0] carr_cycles;
  bit [47:0] carr_rate;
  bit [47:0] sc_phase;
  bit [15:0] loop_word0;
  bit [63:0] rho;
  // Closing record: members, snapshots, notes, skipped tics
  bit [7:0]  members;
  bit [7:0]  snaps;
  bit [7:0]  notes;
  bit [7:0]  skipped;
  bit        reserved_set;

  function new();
    tic = 0;
    tic_count = 0;
    ch = 0;
    flags = 0;
    reason = 0;
    cfg_ver = 0;
    track = 0;
    code_phase = 0;
    epoch = 0;
    ovl_idx = 0;
    sc_count = 0;
    carr_phase = 0;
    carr_cycles = 0;
    carr_rate = 0;
    sc_phase = 0;
    loop_word0 = 0;
    rho = 0;
    members = 0;
    snaps = 0;
    notes = 0;
    skipped = 0;
    reserved_set = 0;
  endfunction

  function bit is_close();
    return flags[MFLAG_CLOSE];
  endfunction

  // Beat 0 is common; a note has nothing else and a closing record only its counts
  function void pack(output grd_beat_t beats[MEAS_BEATS]);
    foreach (beats[b]) beats[b] = '0;
    beats[0][63:0] = tic;
    beats[0][95:64] = tic_count;
    beats[0][102:96] = ch;
    beats[0][111:104] = flags;
    if (flags[MFLAG_CLOSE]) begin
      beats[1][31:0] = {skipped, notes, snaps, members};
      return;
    end
    beats[0][114:112] = reason;
    if (!flags[MFLAG_SNAP]) return;
    beats[0][117:116] = cfg_ver;
    beats[0][119:118] = track;
    beats[1][61:0] = code_phase;
    beats[1][95:64] = epoch;
    beats[1][109:96] = ovl_idx;
    beats[1][127:112] = sc_count;
    beats[2][47:0] = carr_phase;
    beats[2][79:48] = carr_cycles;
    beats[2][127:80] = carr_rate;
    beats[3][47:0] = sc_phase;
    beats[3][63:48] = loop_word0;
    beats[3][127:64] = rho;
  endfunction

  // Unpack every field; bits outside the record's kind show up in a repack
  function void unpack(const ref grd_beat_t beats[MEAS_BEATS]);
    grd_beat_t again[MEAS_BEATS];
    tic = beats[0][63:0];
    tic_count = beats[0][95:64];
    ch = beats[0][102:96];
    flags = beats[0][111:104];
    reason = beats[0][114:112];
    cfg_ver = beats[0][117:116];
    track = beats[0][119:118];
    code_phase = beats[1][61:0];
    epoch = beats[1][95:64];
    ovl_idx = beats[1][109:96];
    sc_count = beats[1][127:112];
    carr_phase = beats[2][47:0];
    carr_cycles = beats[2][79:48];
    carr_rate = beats[2][127:80];
    sc_phase = beats[3][47:0];
    loop_word0 = beats[3][63:48];
    rho = beats[3][127:64];
    {skipped, notes, snaps, members} = beats[1][31:0];
    pack(again);
    reserved_set = 0;
    foreach (again[b]) if (again[b] != beats[b]) reserved_set = 1;
  endfunction

  function string diff(grd_meas_rec other);
    string s;
    s = "";
    if (tic != other.tic) s = {s, $sformatf(" tic %0d/%0d", tic, other.tic)};
    if (tic_count != other.tic_count) s = {s, $sformatf(" tic count %0d/%0d", tic_count, other.tic_count)};
    if (ch != other.ch) s = {s, $sformatf(" ch %0d/%0d", ch, other.ch)};
    if (flags != other.flags) s = {s, $sformatf(" flags %b/%b", flags, other.flags)};
    if (reason != other.reason) s = {s, $sformatf(" reason %0d/%0d", reason, other.reason)};
    if (flags[MFLAG_CLOSE] || other.flags[MFLAG_CLOSE]) begin
      if ({members, snaps, notes, skipped} != {other.members, other.snaps, other.notes, other.skipped})
        s = {s, $sformatf(" members,snaps,notes,skipped %0d,%0d,%0d,%0d/%0d,%0d,%0d,%0d", members, snaps, notes,
                          skipped, other.members, other.snaps, other.notes, other.skipped)};
    end else if (flags[MFLAG_SNAP] || other.flags[MFLAG_SNAP]) begin
      if (cfg_ver != other.cfg_ver || track != other.track)
        s = {s, $sformatf(" ver,track %0d,%0d/%0d,%0d", cfg_ver, track, other.cfg_ver, other.track)};
      if (code_phase != other.code_phase || epoch != other.epoch)
        s = {s, $sformatf(" code %0d:%h/%0d:%h", epoch, code_phase, other.epoch, other.code_phase)};
      if (ovl_idx != other.ovl_idx) s = {s, $sformatf(" ovl %0d/%0d", ovl_idx, other.ovl_idx)};
      if (sc_count != other.sc_count || sc_phase != other.sc_phase)
        s = {s, $sformatf(" sc %h.%h/%h.%h", sc_count, sc_phase, other.sc_count, other.sc_phase)};
      if (carr_cycles != other.carr_cycles || carr_phase != other.carr_phase)
        s = {s, $sformatf(" carr %0d.%h/%0d.%h", $signed(carr_cycles), carr_phase, $signed(other.carr_cycles),
                          other.carr_phase)};
      if (carr_rate != other.carr_rate) s = {s, $sformatf(" carr_rate %h/%h", carr_rate, other.carr_rate)};
      if (loop_word0 != other.loop_word0) s = {s, $sformatf(" word0 %h/%h", loop_word0, other.loop_word0)};
      if (rho != other.rho) s = {s, $sformatf(" rho %h/%h", rho, other.rho)};
    end
    if (reserved_set || other.reserved_set) s = {s, " reserved bits set"};
    return s;
  endfunction

  function string show();
    if (flags[MFLAG_CLOSE])
      return $sformatf("tic %0d (#%0d) close: %0d members, %0d snapshots, %0d notes, %0d skipped", tic,
                       tic_count, members, snaps, notes, skipped);
    if (!flags[MFLAG_SNAP]) return $sformatf("tic %0d (#%0d) ch %0d note %0d", tic, tic_count, ch, reason);
    return $sformatf("tic %0d (#%0d) ch %0d ver %0d code %0d:%h carr %0d.%h%s", tic, tic_count, ch, cfg_ver, epoch,
                     code_phase, $signed(carr_cycles), carr_phase, flags[MFLAG_LOOP] ? " loop" : "");
  endfunction
endclass
