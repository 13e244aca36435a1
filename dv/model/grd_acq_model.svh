// Acquisition engine: request checks, decimation, FFT search, peaks, hand-off and result record

// Request statuses of the result record
typedef enum int {
  ACQ_DONE   = 0,
  ACQ_BUSY   = 1,
  ACQ_PARAM  = 2,
  ACQ_LONG   = 3,
  ACQ_SPAN   = 4,
  ACQ_PORT   = 5,
  ACQ_LATE   = 6,
  ACQ_ABORT  = 7,
  ACQ_BOC    = 8
} grd_acq_status_e;

// Record flag bits
localparam int ACQ_FLAG_REACQ = 0;
localparam int ACQ_FLAG_DETECT = 1;
localparam int ACQ_FLAG_START = 2;
localparam int ACQ_FLAG_SIDE_MADE = 3;
localparam int ACQ_FLAG_SIDE_OK = 4;
localparam int ACQ_FLAG_CACHE_HIT = 5;

localparam int ACQ_PEAKS = 4;
localparam int ACQ_CACHE_SEGMENTS = 4;

// Transform pipeline, as its in-place definition computes it. The work arrays re and im
// hold the input in natural order and, after run(), output t (bin bitrev(t)) at position t.
class grd_acq_fft;
  int unsigned points;
  int unsigned log2n;
  int          tc[];
  int          ts[];
  int          re[];
  int          im[];
  // Outputs that the last run saturated
  int unsigned clips;

  function new(int unsigned points);
    real angle;
    this.points = points;
    log2n = $clog2(points);
    tc = new[points];
    ts = new[points];
    re = new[points];
    im = new[points];

    // Table values never lie within 10^-3 of a tie, so the rounding is safe in double
    for (int e = 0; e < int'(points); e++) begin
      angle = 6.283185307179586 * real'(e) / real'(points);
      tc[e] = round_away(16384.0 * $cos(angle));
      ts[e] = round_away(16384.0 * $sin(angle));
    end
  endfunction

  static function int round_away(real x);
    if (x >= 0.0) return int'($floor(x + 0.5));
    return -int'($floor(-x + 0.5));
  endfunction

  static function longint sat(longint x, int bits);
    longint hi;
    hi = (longint'(1) << (bits - 1)) - 1;
    if (x > hi) return hi;
    if (x < -hi - 1) return -hi - 1;
    return x;
  endfunction

  static function longint rnd(longint x, int k);
    if (k == 0) return x;
    return (x + (longint'(1) << (k - 1))) >>> k;
  endfunction

  function int clip16(longint x);
    longint y;
    y = sat(x, 16);
    if (y != x) clips++;
    return int'(y);
  endfunction

  static function int unsigned bitrev(int unsigned t, int unsigned bits);
    int unsigned r;
    r = 0;
    for (int b = 0; b < int'(bits); b++) r = (r << 1) | ((t >> b) & 1);
    return r;
  endfunction

  function void run(bit [12:0] mask);
    int unsigned size;
    int unsigned half;
    int          ar;
    int          ai;
    int          br;
    int          bi;
    int          v[4];
    bit          shift;
    clips = 0;
    for (int s = 0; s < int'(log2n); s++) begin
      size = points >> s;
      half = size / 2;
      shift = mask[s];

      // Butterflies
      for (int unsigned base = 0; base < points; base += size) begin
        bit rotate;
        rotate = (s % 2 == 1) && ((base / size) % 2 == 1);
        for (int unsigned i = 0; i < half; i++) begin
          ar = re[base+i];
          ai = im[base+i];
          br = re[base+i+half];
          bi = im[base+i+half];
          if (rotate) begin
            int keep;
            keep = br;
            br = bi;
            bi = -keep;
          end
          v[0] = ar + br;
          v[1] = ai + bi;
          v[2] = ar - br;
          v[3] = ai - bi;
          // A shifted 65,535 gives 32,768, which does not fit the 16-bit array, so it is saturated
          foreach (v[k]) v[k] = clip16(shift ? ((v[k] + 1) >>> 1) : v[k]);
          re[base+i] = v[0];
          im[base+i] = v[1];
          re[base+i+half] = v[2];
          im[base+i+half] = v[3];
        end
      end

      // Twiddles after the second stage of a pair
      if (s % 2 == 1 && (points >> (s - 1)) >= 8) begin
        int unsigned block;
        int unsigned quarter;
        block = points >> (s - 1);
        quarter = block / 4;
        for (int unsigned p = 0; p < points; p++) begin
          int unsigned local_pos;
          int unsigned b1;
          int unsigned b2;
          int unsigned r;
          int unsigned e;
          longint a;
          longint b;
          local_pos = p % block;
          b1 = local_pos / (block / 2);
          b2 = (local_pos / quarter) % 2;
          r = local_pos % quarter;
          e = (r * (b1 + 2 * b2) * (points / block)) % points;
          a = re[p];
          b = im[p];
          re[p] = clip16(rnd(a * tc[e] + b * ts[e], 14));
          im[p] = clip16(rnd(b * tc[e] - a * ts[e], 14));
        end
      end
    end
  endfunction
endclass

// One request as the acquisition registers (or a reacquisition entry) give it
class grd_acq_req;
  int unsigned     port;
  int unsigned     code_slot;
  int unsigned     spc_log2;
  int unsigned     boc_ratio;
  bit              boc_cos;
  int unsigned     tag;
  int unsigned     len;
  int unsigned     coh;
  int unsigned     noncoh;
  int              dop_min;
  int unsigned     dop_bins;
  int unsigned     fine_log2;
  longint unsigned start;
  bit              handoff_en;
  int unsigned     handoff_ch;
  int unsigned     thresh;
  int unsigned     margin;
  bit [47:0]       code_rate;
  int unsigned     aid_code;
  int unsigned     aid_shift;
  int unsigned     qshift;
  int unsigned     prod_shift;
  int unsigned     side_thr;
  bit [12:0]       scale_data;
  bit [12:0]       scale_code;
  bit              reacq;

  function grd_acq_req copy();
    grd_acq_req c;
    c = new();
    c.port = port;
    c.code_slot = code_slot;
    c.spc_log2 = spc_log2;
    c.boc_ratio = boc_ratio;
    c.boc_cos = boc_cos;
    c.tag = tag;
    c.len = len;
    c.coh = coh;
    c.noncoh = noncoh;
    c.dop_min = dop_min;
    c.dop_bins = dop_bins;
    c.fine_log2 = fine_log2;
    c.start = start;
    c.handoff_en = handoff_en;
    c.handoff_ch = handoff_ch;
    c.thresh = thresh;
    c.margin = margin;
    c.code_rate = code_rate;
    c.aid_code = aid_code;
    c.aid_shift = aid_shift;
    c.qshift = qshift;
    c.prod_shift = prod_shift;
    c.side_thr = side_thr;
    c.scale_data = scale_data;
    c.scale_code = scale_code;
    c.reacq = reacq;
    return c;
  endfunction

  function int unsigned spc();
    return 1 << spc_log2;
  endfunction

  function int unsigned period();
    return len * spc();
  endfunction

  function int unsigned fine();
    return 1 << fine_log2;
  endfunction

  function int unsigned hypotheses();
    return dop_bins * fine();
  endfunction

  function string describe();
    return $sformatf("port %0d slot %0d len %0d spc %0d boc %0d%s coh %0d noncoh %0d dop %0d+%0d/%0d start %0d",
                     port, code_slot, len, spc(), boc_ratio, boc_cos ? "c" : "s", coh, noncoh, dop_min,
                     dop_bins, fine(), start);
  endfunction
endclass

// Acquisition register file as the host sees it
class grd_acq_regs;
  int unsigned points;
  bit [31:0]   ctrl;
  bit [31:0]   code;
  bit [31:0]   len;
  bit [31:0]   doppler;
  bit [31:0]   count;
  bit [31:0]   start_lo;
  bit [31:0]   start_hi;
  bit [31:0]   handoff;
  bit [31:0]   margin;
  bit [31:0]   code_rate_lo;
  bit [31:0]   code_rate_hi;
  bit [31:0]   aid;
  bit [31:0]   scale;
  bit [31:0]   scale_data;
  bit [31:0]   scale_code;

  function new(int unsigned points);
    this.points = points;
    reset();
  endfunction

  function void reset();
    ctrl = 0;
    code = 32'h2000;
    len = 0;
    doppler = 0;
    count = 32'h0101;
    start_lo = 0;
    start_hi = 0;
    handoff = 0;
    margin = 4096;
    code_rate_lo = 0;
    code_rate_hi = 32'h0800;
    aid = 0;
    scale = 32'h0080_0905;
    scale_data = (points == 8192) ? 32'h00AA : 32'h002A;
    scale_code = (points == 8192) ? 32'h02AA : 32'h00AA;
  endfunction

  // Field masks of the read-write registers
  function bit write(bit [11:0] offset, bit [31:0] value);
    case (offset)
      12'hA00: ctrl = value & 32'h3;
      12'hA0C: code = value & 32'hFF3F_333F;
      12'hA10: len = value & 32'h7FFF;
      12'hA14: doppler = value & 32'h3_FFFF;
      12'hA18: count = value & 32'h3F0F;
      12'hA1C: start_lo = value;
      12'hA20: start_hi = value;
      12'hA24: handoff = value & 32'hFFFF_007F;
      12'hA28: margin = value & 32'hFF_FFFF;
      12'hA2C: code_rate_lo = value;
      12'hA30: code_rate_hi = value & 32'hFFFF;
      12'hA34: aid = value & 32'hF_FFFF;
      12'hA38: scale = value & 32'hFF_1F0F;
      12'hA3C: scale_data = value & 32'h1FFF;
      12'hA40: scale_code = value & 32'h1FFF;
      default: return 0;
    endcase
    return 1;
  endfunction

  // Read-back of a read-write register; 0 and no hit for any other offset
  function bit read(bit [11:0] offset, output bit [31:0] value);
    case (offset)
      12'hA00: value = ctrl;
      12'hA0C: value = code;
      12'hA10: value = len;
      12'hA14: value = doppler;
      12'hA18: value = count;
      12'hA1C: value = start_lo;
      12'hA20: value = start_hi;
      12'hA24: value = handoff;
      12'hA28: value = margin;
      12'hA2C: value = code_rate_lo;
      12'hA30: value = code_rate_hi;
      12'hA34: value = aid;
      12'hA38: value = scale;
      12'hA3C: value = scale_data;
      12'hA40: value = scale_code;
      default: begin
        value = 0;
        return 0;
      end
    endcase
    return 1;
  endfunction

  function grd_acq_req request();
    grd_acq_req r;
    r = new();
    r.code_slot = code[5:0];
    r.port = code[9:8];
    r.spc_log2 = code[13:12];
    r.boc_ratio = code[20:16];
    r.boc_cos = code[21];
    r.tag = code[31:24];
    r.len = len[14:0];
    r.dop_min = int'($signed(doppler[7:0]));
    r.dop_bins = doppler[15:8];
    r.fine_log2 = doppler[17:16];
    r.coh = count[3:0];
    r.noncoh = count[13:8];
    r.start = {start_hi, start_lo};
    r.handoff_en = ctrl[0];
    r.handoff_ch = handoff[6:0];
    r.thresh = handoff[31:16];
    r.margin = margin[23:0];
    r.code_rate = {code_rate_hi[15:0], code_rate_lo};
    r.aid_code = aid[15:0];
    r.aid_shift = aid[19:16];
    r.qshift = scale[3:0];
    r.prod_shift = scale[12:8];
    r.side_thr = scale[23:16];
    r.scale_data = scale_data[12:0];
    r.scale_code = scale_code[12:0];
    r.reacq = 0;
    return r;
  endfunction

  // Register values that give a request (the inverse of request(), for tests)
  function void set_request(grd_acq_req r);
    code = 32'(r.code_slot) | (32'(r.port) << 8) | (32'(r.spc_log2) << 12) | (32'(r.boc_ratio) << 16) |
           (32'(r.boc_cos) << 21) | (32'(r.tag) << 24);
    len = 32'(r.len);
    doppler = {24'd0, 8'(r.dop_min)} | (32'(r.dop_bins) << 8) | (32'(r.fine_log2) << 16);
    count = 32'(r.coh) | (32'(r.noncoh) << 8);
    {start_hi, start_lo} = r.start;
    ctrl[0] = r.handoff_en;
    handoff = 32'(r.handoff_ch) | (32'(r.thresh) << 16);
    margin = 32'(r.margin);
    {code_rate_hi, code_rate_lo} = 64'(r.code_rate);
    aid = 32'(r.aid_code) | (32'(r.aid_shift) << 16);
    scale = 32'(r.qshift) | (32'(r.prod_shift) << 8) | (32'(r.side_thr) << 16);
    scale_data = 32'(r.scale_data);
    scale_code = 32'(r.scale_code);
  endfunction
endclass

// Search result and its record fields
class grd_acq_result;
  grd_acq_status_e status;
  int unsigned     peak_count;
  int unsigned     peak_tau[ACQ_PEAKS];
  int              peak_dop[ACQ_PEAKS];
  longint unsigned peak_power[ACQ_PEAKS];
  longint unsigned noise_floor;
  int unsigned     band_cells;
  bit              side_made;
  bit              side_ok;
  longint unsigned side_power;
  bit              detect;
  bit              cache_hit;
  // Search-time formula terms
  longint unsigned groups;
  int unsigned     segments;
  int unsigned     recomputed;

  function new();
    status = ACQ_DONE;
    peak_count = 0;
    foreach (peak_tau[k]) begin
      peak_tau[k] = 0;
      peak_dop[k] = 0;
      peak_power[k] = 0;
    end
    noise_floor = 0;
    band_cells = 0;
    side_made = 0;
    side_ok = 0;
    side_power = 0;
    detect = 0;
    cache_hit = 0;
    groups = 0;
    segments = 0;
    recomputed = 0;
  endfunction
endclass

// Acquisition result record as it appears in memory
class grd_acq_rec;
  bit [63:0] start;
  bit [63:0] target;
  bit [7:0]  tag;
  bit [1:0]  port;
  bit [5:0]  code_slot;
  bit [3:0]  status;
  bit [5:0]  flags;
  bit [6:0]  handoff_ch;
  bit [2:0]  verdict;
  bit [3:0]  power_shift;
  bit [31:0] noise_floor;
  bit [31:0] side_power;
  bit [15:0] tau[ACQ_PEAKS];
  bit [15:0] dop[ACQ_PEAKS];
  bit [31:0] power[ACQ_PEAKS];
  bit        reserved_set;

  function void pack(output grd_beat_t beats[ACQ_BEATS]);
    foreach (beats[b]) beats[b] = '0;
    beats[0][63:0] = start;
    beats[0][127:64] = target;
    beats[1][7:0] = tag;
    beats[1][9:8] = port;
    beats[1][15:10] = code_slot;
    beats[1][19:16] = status;
    beats[1][25:20] = flags;
    beats[1][34:28] = handoff_ch;
    beats[1][38:36] = verdict;
    beats[1][43:40] = power_shift;
    beats[1][95:64] = noise_floor;
    beats[1][127:96] = side_power;
    for (int k = 0; k < ACQ_PEAKS; k++) begin
      beats[2 + k / 2][64*(k%2)+:16] = tau[k];
      beats[2 + k / 2][64*(k%2)+16+:16] = dop[k];
      beats[2 + k / 2][64*(k%2)+32+:32] = power[k];
    end
  endfunction

  function void unpack(const ref grd_beat_t beats[ACQ_BEATS]);
    grd_beat_t again[ACQ_BEATS];
    start = beats[0][63:0];
    target = beats[0][127:64];
    tag = beats[1][7:0];
    port = beats[1][9:8];
    code_slot = beats[1][15:10];
    status = beats[1][19:16];
    flags = beats[1][25:20];
    handoff_ch = beats[1][34:28];
    verdict = beats[1][38:36];
    power_shift = beats[1][43:40];
    noise_floor = beats[1][95:64];
    side_power = beats[1][127:96];
    for (int k = 0; k < ACQ_PEAKS; k++) begin
      tau[k] = beats[2 + k / 2][64*(k%2)+:16];
      dop[k] = beats[2 + k / 2][64*(k%2)+16+:16];
      power[k] = beats[2 + k / 2][64*(k%2)+32+:32];
    end
    pack(again);
    reserved_set = 0;
    foreach (again[b]) if (again[b] != beats[b]) reserved_set = 1;
  endfunction

  // Field-by-field differences, empty when equal
  function string diff(grd_acq_rec other);
    string s;
    s = "";
    if (start != other.start) s = {s, $sformatf(" start %0d/%0d", start, other.start)};
    if (target != other.target) s = {s, $sformatf(" target %0d/%0d", target, other.target)};
    if (tag != other.tag) s = {s, $sformatf(" tag %0d/%0d", tag, other.tag)};
    if (port != other.port) s = {s, $sformatf(" port %0d/%0d", port, other.port)};
    if (code_slot != other.code_slot) s = {s, $sformatf(" slot %0d/%0d", code_slot, other.code_slot)};
    if (status != other.status) s = {s, $sformatf(" status %0d/%0d", status, other.status)};
    if (flags != other.flags) s = {s, $sformatf(" flags %b/%b", flags, other.flags)};
    if (handoff_ch != other.handoff_ch) s = {s, $sformatf(" channel %0d/%0d", handoff_ch, other.handoff_ch)};
    if (verdict != other.verdict) s = {s, $sformatf(" verdict %0d/%0d", verdict, other.verdict)};
    if (power_shift != other.power_shift) s = {s, $sformatf(" shift %0d/%0d", power_shift, other.power_shift)};
    if (noise_floor != other.noise_floor) s = {s, $sformatf(" floor %0d/%0d", noise_floor, other.noise_floor)};
    if (side_power != other.side_power) s = {s, $sformatf(" side %0d/%0d", side_power, other.side_power)};
    for (int k = 0; k < ACQ_PEAKS; k++)
      if (tau[k] != other.tau[k] || dop[k] != other.dop[k] || power[k] != other.power[k])
        s = {s, $sformatf(" peak%0d (%0d, %0d, %0d)/(%0d, %0d, %0d)", k, tau[k], $signed(dop[k]), power[k],
                          other.tau[k], $signed(other.dop[k]), other.power[k])};
    if (reserved_set) s = {s, " reserved bits set"};
    return s;
  endfunction
endclass

// The engine's arithmetic and bookkeeping for one build
class grd_acq_model;
  int unsigned points;
  int unsigned log2n;
  int unsigned lag_window;
  int unsigned capture_size;
  int unsigned num_ports;
  grd_acq_fft  fft;
  int          cr[64];
  int          sr[64];
  int          spectrum_re[];
  int          spectrum_im[];
  bit          code_copy[];

  // Spectrum cache: tag, validity and segments 0 to 3
  bit          cache_valid;
  grd_acq_req  cache_tag;
  int          cache_re[ACQ_CACHE_SEGMENTS][];
  int          cache_im[ACQ_CACHE_SEGMENTS][];

  // Last search, for inspection by tests
  int          capture_i[];
  int          capture_q[];
  longint unsigned scanned_cells;
  longint unsigned power_sum;
  int unsigned     exponent_max;
  longint unsigned inverse_max;
  longint unsigned inverse_clips;
  longint unsigned sum_clips;
  longint unsigned data_clips;
  longint unsigned band_overlaps;

  function new(int unsigned points, int unsigned num_ports);
    this.points = points;
    this.num_ports = num_ports;
    log2n = $clog2(points);
    lag_window = points / 2;
    capture_size = (points == 8192) ? 65536 : 32768;
    fft = new(points);
    spectrum_re = new[points];
    spectrum_im = new[points];
    for (int q = 0; q < 64; q++) begin
      cr[q] = grd_acq_fft::round_away(127.0 * $cos(6.283185307179586 * real'(q) / 64.0));
      sr[q] = grd_acq_fft::round_away(127.0 * $sin(6.283185307179586 * real'(q) / 64.0));
    end
    foreach (cache_re[m]) begin
      cache_re[m] = new[points];
      cache_im[m] = new[points];
    end
    flush();
  endfunction

  function void flush();
    cache_valid = 0;
    cache_tag = null;
  endfunction

  // Derived sizes
  function int unsigned windows(grd_acq_req r);
    return (r.period() + lag_window - 1) / lag_window;
  endfunction

  function int unsigned segments(grd_acq_req r);
    return (r.coh * r.period() + lag_window - 1) / lag_window;
  endfunction

  function longint unsigned need(grd_acq_req r);
    return longint'(windows(r) + segments(r)) * lag_window +
           longint'(r.noncoh - 1) * r.coh * r.period();
  endfunction

  // Port samples from START that the capture reads
  function longint unsigned capture_span(grd_acq_req r);
    return 8 * need(r) + 7;
  endfunction

  // Search-time formula: cycles from the capture's end to the record, without the verdict wait
  function void search_time(grd_acq_req r, output longint unsigned lo, output longint unsigned hi);
    longint unsigned g;
    longint unsigned m;
    longint unsigned rc;
    g = longint'(windows(r)) * r.hypotheses() * r.noncoh;
    m = segments(r);
    rc = (m > ACQ_CACHE_SEGMENTS) ? m - ACQ_CACHE_SEGMENTS : 0;
    lo = g * ((m + rc + 2) * points) + points;
    hi = g * ((m + rc + 2) * points + 80) + points + 1024;
  endfunction

  // Parameter checks in order; port state and write index as seen in the cycle of the check
  function grd_acq_status_e check(grd_acq_req r, bit port_up, longint unsigned write_index);
    if (r.port >= num_ports || r.len < CODE_LEN_MIN || r.len > CODE_LEN_MAX || r.spc_log2 > 2 || r.coh == 0 ||
        r.noncoh == 0 || r.noncoh > 32 || r.dop_bins == 0 || r.dop_min + int'(r.dop_bins) - 1 > 127 ||
        r.fine_log2 > 3)
      return ACQ_PARAM;
    if (r.boc_ratio != 0 && (1 << r.spc_log2) < 2 * r.boc_ratio) return ACQ_BOC;
    if (r.period() > capture_size / 2) return ACQ_LONG;
    if (need(r) > capture_size) return ACQ_SPAN;
    if (!port_up) return ACQ_PORT;
    if (r.start < write_index) return ACQ_LATE;
    return ACQ_DONE;
  endfunction

  function bit same_tag(grd_acq_req a, grd_acq_req b);
    return a.code_slot == b.code_slot && a.len == b.len && a.spc_log2 == b.spc_log2 &&
           a.boc_ratio == b.boc_ratio && a.boc_cos == b.boc_cos && a.coh == b.coh &&
           (a.scale_code & 13'((1 << log2n) - 1)) == (b.scale_code & 13'((1 << log2n) - 1));
  endfunction

  // Tag lookup when a request is accepted; on a miss the cache takes the new tag
  function bit lookup(grd_acq_req r);
    bit hit;
    hit = cache_valid && cache_tag != null && same_tag(cache_tag, r);
    if (!hit) begin
      cache_tag = r.copy();
      cache_valid = 0;
    end
    return hit;
  endfunction

  // Code sample value (+-64) of sample q of one period, from the engine's copy of the code
  function int code_sample(grd_acq_req r, int unsigned q);
    int unsigned chip;
    int unsigned j;
    int unsigned h;
    bit          s;
    chip = q >> r.spc_log2;
    j = q % r.spc();
    h = 2 * r.boc_ratio * chip + (2 * r.boc_ratio * j) / r.spc();
    if (r.boc_ratio == 0) s = 0;
    else if (r.boc_cos) s = ((h >> 1) ^ h) & 1;
    else s = (h >> 1) & 1;
    return (code_copy[chip] ^ s) ? -64 : 64;
  endfunction

  // Code spectrum of segment m into spectrum_re and spectrum_im, in bin order
  function void code_spectrum(grd_acq_req r, int unsigned m);
    longint unsigned limit;
    limit = longint'(r.coh) * r.period();
    for (int unsigned i = 0; i < points; i++) begin
      longint unsigned pos;
      pos = longint'(m) * lag_window + i;
      fft.re[i] = (i < lag_window && pos < limit) ? code_sample(r, int'(pos % r.period())) : 0;
      fft.im[i] = 0;
    end
    fft.run(r.scale_code);
    for (int unsigned t = 0; t < points; t++) begin
      int unsigned b;
      b = grd_acq_fft::bitrev(t, log2n);
      spectrum_re[b] = int'(grd_acq_fft::sat(fft.re[t], 12));
      spectrum_im[b] = int'(grd_acq_fft::sat(fft.im[t], 12));
    end
  endfunction

  // Capture codes from the port levels x[k] of indexes START + k (erased samples at level 0)
  function void decimate(grd_acq_req r, const ref int x_i[], const ref int x_q[]);
    longint unsigned count;
    count = need(r);
    capture_i = new[count];
    capture_q = new[count];
    for (longint unsigned c = 0; c < count; c++) begin
      int v_i;
      int v_q;
      v_i = 0;
      v_q = 0;
      for (int t = 0; t < 15; t++) begin
        int h;
        h = 8 - ((t > 7) ? t - 7 : 7 - t);
        v_i += h * x_i[8*c+t];
        v_q += h * x_q[8*c+t];
      end
      capture_i[c] = 2 * clamp_code((v_i >>> r.qshift) + 8) - 15;
      capture_q[c] = 2 * clamp_code((v_q >>> r.qshift) + 8) - 15;
    end
  endfunction

  static function int clamp_code(int x);
    if (x < 0) return 0;
    if (x > 15) return 15;
    return x;
  endfunction

  // Magnitude for the block exponent (-v - 1 below zero) and bit length
  static function int magnitude(int v);
    return (v < 0) ? -v - 1 : v;
  endfunction

  static function int unsigned bit_length(longint unsigned z);
    int unsigned bits;
    bits = 0;
    while (z != 0) begin
      bits++;
      z = z >> 1;
    end
    return bits;
  endfunction

  static function int unsigned circular_distance(int unsigned a, int unsigned b, int unsigned period);
    int unsigned d;
    d = (a > b) ? a - b : b - a;
    d = d % period;
    return (d < period - d) ? d : period - d;
  endfunction

  // The full search over the capture held in capture_i/q. Cached spectra are used on a hit,
  // the copy of the code taken at the request everywhere else.
  function grd_acq_result search(grd_acq_req r, bit code[], bit hit);
    grd_acq_result   res;
    int unsigned     period;
    int unsigned     w_count;
    int unsigned     m_count;
    int unsigned     nd;
    int unsigned     fine;
    int unsigned     spc;
    int              seg_re[][];
    int              seg_im[][];
    int              y_re[];
    int              y_im[];
    longint unsigned acc[];
    // Peak list with each entry's window, hypothesis and side powers
    int unsigned     list_tau[$];
    int              list_dop[$];
    longint unsigned list_pow[$];
    int unsigned     list_w[$];
    int unsigned     list_d[$];
    int unsigned     list_u[$];
    longint unsigned list_minus[$];
    longint unsigned list_plus[$];
    bit              list_side[$];
    longint unsigned list_band[$];
    int unsigned     list_cells[$];
    int unsigned     side_d;
    longint unsigned band_sum;
    int unsigned     band_cells;
    int              largest;
    int unsigned     exponent;
    bit              side_possible;
    // Data spectra by capture offset and fine step, shared by windows and bins
    int              data_re[string][];
    int              data_im[string][];

    res = new();
    res.cache_hit = hit;
    code_copy = code;
    period = r.period();
    w_count = windows(r);
    m_count = segments(r);
    nd = r.hypotheses();
    fine = r.fine();
    spc = r.spc();
    res.segments = m_count;
    res.recomputed = (m_count > ACQ_CACHE_SEGMENTS) ? m_count - ACQ_CACHE_SEGMENTS : 0;
    res.groups = longint'(w_count) * nd * r.noncoh;
    side_possible = (r.boc_ratio == 1 || r.boc_ratio == 2 || r.boc_ratio == 4) && (spc % r.boc_ratio == 0);
    side_d = side_possible ? spc / r.boc_ratio : 0;

    // Code spectra: cached segments, then the others from the copy
    seg_re = new[m_count];
    seg_im = new[m_count];
    for (int unsigned m = 0; m < m_count; m++) begin
      seg_re[m] = new[points];
      seg_im[m] = new[points];
      if (m < ACQ_CACHE_SEGMENTS && hit) begin
        seg_re[m] = cache_re[m];
        seg_im[m] = cache_im[m];
      end else begin
        code_spectrum(r, m);
        seg_re[m] = spectrum_re;
        seg_im[m] = spectrum_im;
        if (m < ACQ_CACHE_SEGMENTS) begin
          cache_re[m] = seg_re[m];
          cache_im[m] = seg_im[m];
        end
      end
    end
    if (!hit) cache_valid = 1;

    y_re = new[points];
    y_im = new[points];
    acc = new[lag_window];
    scanned_cells = 0;
    power_sum = 0;
    exponent_max = 0;
    inverse_max = 0;
    inverse_clips = 0;
    sum_clips = 0;
    data_clips = 0;
    band_overlaps = 0;

    for (int unsigned w = 0; w < w_count; w++) begin
      for (int unsigned d = 0; d < nd; d++) begin
        int k;
        int unsigned rstep;
        int dop;
        int unsigned first_new;
        k = r.dop_min + int'(d / fine);
        rstep = d % fine;
        dop = 256 * k + int'(256 * rstep / fine);
        for (int unsigned p = 0; p < r.noncoh; p++) begin

          // Coherent sum of the segment products
          for (int unsigned m = 0; m < m_count; m++) begin
            longint unsigned offset;
            string key;
            offset = longint'(w) * lag_window + longint'(p) * r.coh * period + longint'(m) * lag_window;
            key = $sformatf("%0d/%0d", offset, rstep);
            if (!data_re.exists(key)) begin
              for (int unsigned i = 0; i < points; i++) begin
                longint unsigned c;
                int unsigned q;
                c = offset + i;
                q = int'((c * rstep) >> (log2n + r.fine_log2 - 6)) % 64;
                fft.re[i] = capture_i[c] * cr[q] + capture_q[c] * sr[q];
                fft.im[i] = capture_q[c] * cr[q] - capture_i[c] * sr[q];
              end
              fft.run(r.scale_data);
              data_clips += fft.clips;
              data_re[key] = fft.re;
              data_im[key] = fft.im;
            end
            for (int unsigned t = 0; t < points; t++) begin
              int unsigned b;
              int unsigned kb;
              longint dr;
              longint di;
              longint kr;
              longint ki;
              longint pr;
              longint pi;
              b = grd_acq_fft::bitrev(t, log2n);
              kb = int'((longint'(b) - k) & longint'(points - 1));
              dr = data_re[key][t];
              di = data_im[key][t];
              kr = seg_re[m][kb];
              ki = seg_im[m][kb];
              pr = grd_acq_fft::rnd(dr * kr + di * ki, r.prod_shift);
              pi = grd_acq_fft::rnd(di * kr - dr * ki, r.prod_shift);
              if (((k * int'(m)) % 2) != 0) begin
                pr = -pr;
                pi = -pi;
              end
              if (m != 0) begin
                pr += y_re[t];
                pi += y_im[t];
              end
              y_re[t] = int'(grd_acq_fft::sat(pr, 20));
              y_im[t] = int'(grd_acq_fft::sat(pi, 20));
              if (y_re[t] != pr || y_im[t] != pi) sum_clips++;
            end
          end

          // Block exponent of the coherent sum
          largest = 0;
          for (int unsigned t = 0; t < points; t++) begin
            if (magnitude(y_re[t]) > largest) largest = magnitude(y_re[t]);
            if (magnitude(y_im[t]) > largest) largest = magnitude(y_im[t]);
          end
          exponent = (bit_length(largest) > 14) ? bit_length(largest) - 14 : 0;
          exponent_max = (exponent > exponent_max) ? exponent : exponent_max;

          // Inverse through the forward transform of the conjugate, halving at every stage,
          // powers back on the common scale into the lags
          for (int unsigned i = 0; i < points; i++) begin
            int unsigned t;
            t = grd_acq_fft::bitrev(i, log2n);
            fft.re[i] = int'(grd_acq_fft::rnd(longint'(y_re[t]), exponent));
            fft.im[i] = int'(grd_acq_fft::rnd(-longint'(y_im[t]), exponent));
          end
          fft.run(13'((1 << log2n) - 1));
          inverse_clips += fft.clips;
          for (int unsigned t = 0; t < points; t++) begin
            int unsigned u;
            longint unsigned power;
            u = grd_acq_fft::bitrev(t, log2n);
            if (u >= lag_window) continue;
            power = longint'(longint'(fft.re[t]) * fft.re[t] + longint'(fft.im[t]) * fft.im[t]);
            inverse_max = (power > inverse_max) ? power : inverse_max;
            power = power << (2 * exponent);
            acc[u] = (p == 0) ? power : acc[u] + power;
          end
        end

        // Scan the final cells in delivery order
        first_new = 0;
        for (int unsigned t = 0; t < points; t++) begin
          int unsigned u;
          int unsigned tau;
          longint unsigned power;
          int found;
          int place;
          u = grd_acq_fft::bitrev(t, log2n);
          if (u >= lag_window) continue;
          tau = w * lag_window + u;
          if (tau >= period) continue;
          power = acc[u];
          scanned_cells++;
          power_sum += power;
          found = -1;
          foreach (list_tau[e])
            if (circular_distance(list_tau[e], tau, period) <= spc) begin
              found = e;
              break;
            end
          if (found >= 0) begin
            if (power <= list_pow[found]) continue;
            list_tau.delete(found);
            list_dop.delete(found);
            list_pow.delete(found);
            list_w.delete(found);
            list_d.delete(found);
            list_u.delete(found);
            list_minus.delete(found);
            list_plus.delete(found);
            list_side.delete(found);
            list_band.delete(found);
            list_cells.delete(found);
          end else begin
            if (list_tau.size() == ACQ_PEAKS && power <= list_pow[ACQ_PEAKS-1]) continue;
            if (list_tau.size() == ACQ_PEAKS) begin
              void'(list_tau.pop_back());
              void'(list_dop.pop_back());
              void'(list_pow.pop_back());
              void'(list_w.pop_back());
              void'(list_d.pop_back());
              void'(list_u.pop_back());
              void'(list_minus.pop_back());
              void'(list_plus.pop_back());
              void'(list_side.pop_back());
              void'(list_band.pop_back());
              void'(list_cells.pop_back());
            end
          end
          place = 0;
          while (place < list_pow.size() && list_pow[place] >= power) place++;
          list_tau.insert(place, tau);
          list_dop.insert(place, dop);
          list_pow.insert(place, power);
          list_w.insert(place, w);
          list_d.insert(place, d);
          list_u.insert(place, u);
          list_minus.insert(place, 0);
          list_plus.insert(place, 0);
          list_side.insert(place, 0);
          list_band.insert(place, 0);
          list_cells.insert(place, 0);
        end

        // Side cells and noise-floor bands of the entries this window and hypothesis placed. A
        // lag within a chip of an entry of the row ahead in the list stays in that entry's band.
        foreach (list_tau[e])
          if (list_w[e] == w && list_d[e] == d) begin
            list_side[e] = side_possible && list_u[e] >= side_d && list_u[e] + side_d < lag_window;
            if (list_side[e]) begin
              list_minus[e] = acc[list_u[e]-side_d];
              list_plus[e] = acc[list_u[e]+side_d];
            end
            list_band[e] = 0;
            list_cells[e] = 0;
            for (int u = int'(list_u[e]) - int'(spc); u <= int'(list_u[e]) + int'(spc); u++) begin
              bit taken;
              if (u < 0 || u >= int'(lag_window) || longint'(w) * lag_window + u >= period) continue;
              taken = 0;
              for (int ahead = 0; ahead < e; ahead++)
                if (list_w[ahead] == w && list_d[ahead] == d &&
                    (u > int'(list_u[ahead]) ? u - int'(list_u[ahead]) : int'(list_u[ahead]) - u) <= int'(spc))
                  taken = 1;
              if (taken) begin
                band_overlaps++;
                continue;
              end
              list_band[e] += acc[u];
              list_cells[e]++;
            end
          end
      end
    end

    // Peaks, floor, side test and detection
    res.peak_count = list_tau.size();
    foreach (list_tau[e]) begin
      res.peak_tau[e] = list_tau[e];
      res.peak_dop[e] = list_dop[e];
      res.peak_power[e] = list_pow[e];
    end
    band_sum = 0;
    band_cells = 0;
    foreach (list_tau[e]) begin
      band_sum += list_band[e];
      band_cells += list_cells[e];
    end
    res.band_cells = band_cells;
    res.noise_floor = (scanned_cells == band_cells) ? 0 : (power_sum - band_sum) / (scanned_cells - band_cells);
    if (res.peak_count > 0 && list_side[0]) begin
      res.side_made = 1;
      res.side_power = (list_minus[0] > list_plus[0]) ? list_minus[0] : list_plus[0];
      res.side_ok = 256 * res.side_power <= longint'(r.side_thr) * list_pow[0];
    end
    res.detect = res.peak_count > 0 && 16 * list_pow[0] >= longint'(r.thresh) * res.noise_floor;
    return res;
  endfunction

  // Hand-off START for target T (NO START when T - E does not fit 32 bits)
  function bit handoff(grd_acq_req r, grd_acq_result res, longint unsigned target, output cmd_t cmd);
    longint unsigned  index_e;
    longint unsigned  diff;
    longint           carr;
    longint           aided;
    bit [47:0]        rate;
    bit [127:0]       phase;
    cmd = '0;
    index_e = r.start + 8 * longint'(res.peak_tau[0]) + 3;
    diff = target - index_e;
    if (target < index_e || diff >= (64'd1 << 32)) return 0;
    carr = longint'(res.peak_dop[0]) <<< (37 - log2n);
    aided = (carr * longint'(r.aid_code)) >>> (16 + r.aid_shift);
    rate = 48'(64'(r.code_rate) + 64'(aided));
    phase = (128'(diff) * 128'(rate)) % (128'(r.len) << 48);
    cmd.op = OP_START;
    cmd.ch = CH_W'(r.handoff_ch);
    cmd.target = target;
    cmd.carr_rate = 48'(carr);
    cmd.code_rate = rate;
    cmd.sc_rate = 48'(64'(r.boc_ratio) * 64'(rate));
    cmd.carr_phase = 0;
    cmd.code_phase = 64'(phase);
    cmd.sc_phase = 64'(128'(r.boc_ratio) * phase);
    return 1;
  endfunction

  // Hand-off targets that write indexes from w_first to w_last can give
  static function void target_range(grd_acq_req r, longint unsigned w_first, longint unsigned w_last,
                                    output longint unsigned lo, output longint unsigned hi);
    lo = (w_first + r.margin + 3) & ~64'd3;
    hi = (w_last + r.margin + 3) & ~64'd3;
  endfunction

  // Expected record. T and the verdict come from the issued command when one was issued.
  function grd_acq_rec record(grd_acq_req r, grd_acq_result res, bit issued, longint unsigned target,
                              cmd_reject_e verdict);
    grd_acq_rec rec;
    int unsigned shift;
    rec = new();
    rec.start = r.start;
    rec.target = issued ? target : 0;
    rec.tag = r.tag;
    rec.port = r.port;
    rec.code_slot = r.code_slot;
    rec.status = 4'(res.status);
    rec.flags = '0;
    rec.flags[ACQ_FLAG_REACQ] = r.reacq;
    rec.flags[ACQ_FLAG_CACHE_HIT] = res.cache_hit;
    rec.handoff_ch = r.handoff_ch;
    rec.verdict = 0;
    rec.noise_floor = 0;
    rec.side_power = 0;
    rec.power_shift = 0;
    foreach (rec.tau[k]) begin
      rec.tau[k] = 0;
      rec.dop[k] = 0;
      rec.power[k] = 0;
    end
    rec.reserved_set = 0;
    if (res.status != ACQ_DONE) return rec;
    rec.flags[ACQ_FLAG_DETECT] = res.detect;
    rec.flags[ACQ_FLAG_START] = issued;
    rec.flags[ACQ_FLAG_SIDE_MADE] = res.side_made;
    rec.flags[ACQ_FLAG_SIDE_OK] = res.side_ok;
    rec.verdict = issued ? verdict : 0;
    shift = (res.peak_count > 0 && bit_length(res.peak_power[0]) > 32) ? bit_length(res.peak_power[0]) - 32 : 0;
    rec.power_shift = 4'(shift);
    rec.noise_floor = 32'(res.noise_floor >> shift);
    rec.side_power = ((res.side_power >> shift) > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(res.side_power >> shift);
    for (int k = 0; k < int'(res.peak_count); k++) begin
      rec.tau[k] = 16'(res.peak_tau[k]);
      rec.dop[k] = 16'(res.peak_dop[k]);
      rec.power[k] = 32'(res.peak_power[k] >> shift);
    end
    return rec;
  endfunction
endclass

// What became of one reacquisition request
typedef enum int {
  REACQ_QUEUED  = 0,
  REACQ_DROPPED = 1,
  REACQ_HOST    = 2
} grd_reacq_fate_e;

localparam int ACQ_REACQ_DEPTH = 4;

// Reacquisition queue, its drop counter and IRQ_REACQ. Requests are queued only while REACQ_EN
// is set; while it is clear they are left to the host, and entries already queued wait.
class grd_acq_reacq_queue;
  bit          enable;
  acq_reacq_t  entries[$];
  int unsigned drops;
  bit          irq;

  function new();
    reset();
  endfunction

  // Core reset
  function void reset();
    enable = 0;
    entries.delete();
    drops = 0;
    irq = 0;
  endfunction

  function void set_enable(bit value);
    enable = value;
  endfunction

  // Every request sets IRQ_REACQ, whatever becomes of it
  function grd_reacq_fate_e request(acq_reacq_t e);
    irq = 1;
    if (!enable) return REACQ_HOST;
    if (entries.size() == ACQ_REACQ_DEPTH) begin
      drops++;
      return REACQ_DROPPED;
    end
    entries.push_back(e);
    return REACQ_QUEUED;
  endfunction

  // Queued count of ACQ_STATUS [18:16]
  function int unsigned queued();
    return entries.size();
  endfunction

  // The oldest entry is taken while REACQ_EN is set and no search runs
  function bit take(bit search_running, output acq_reacq_t e);
    e = '0;
    if (!enable || search_running || entries.size() == 0) return 0;
    e = entries.pop_front();
    return 1;
  endfunction

  // Request of an entry: its own fields, the registers for the rest and START at the write
  // index plus 16
  static function grd_acq_req serve(grd_acq_regs regs, acq_reacq_t e, longint unsigned write_index);
    grd_acq_req r;
    r = regs.request();
    r.reacq = 1;
    r.port = e.port;
    r.code_slot = e.code_slot;
    r.len = e.code_len;
    r.boc_ratio = e.boc_ratio;
    r.boc_cos = e.boc_cos;
    r.handoff_ch = e.ch;
    r.start = write_index + 16;
    return r;
  endfunction
endclass
