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
    pack(again);
    reserved_set = 0;
    foreach (again[b]) if (again[b] != beats[b]) reserved_set = 1;
  endfunction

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
    reserved_set = 0;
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
    if (reserved_set || other.reserved_set) s = {s, " reserved bits set"};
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
