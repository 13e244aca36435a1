// Front-end model: ingest chain, histogram, write index and time base

// One buffer write as the model predicts it
typedef struct {
  longint unsigned index;
  smp_t            sample;
} grd_buf_write_t;

// One adaptive notch filter of a port
class grd_notch_model;
  localparam longint W_MAX = 7 * (64'sd1 << 20);
  localparam int RADIUS_MAX = 12;
  localparam int COEF_DELAY = 3;

  static int table_q[256];
  static bit table_ready = 0;

  // Settings
  bit          en;
  int unsigned radius;
  int unsigned step;
  longint      start;

  // State
  longint      t_i;
  longint      t_q;
  longint      w;
  longint      w_history[COEF_DELAY];
  int          warm_up;

  // Values outside the widths the specification proves, counted for the tests
  int unsigned range_errors;

  function new();
    if (!table_ready) begin
      for (int j = 0; j < 256; j++)
        table_q[j] = int'($floor(131072.0 * $sin(6.283185307179586 * (real'(j) + 0.5) / 1024.0) + 0.5));
      table_ready = 1;
    end
    reset();
  endfunction

  function void reset();
    en = 0;
    radius = 6;
    step = 18;
    start = 0;
    range_errors = 0;
    clear();
  endfunction

  function void clear();
    t_i = 0;
    t_q = 0;
    w = start;
    foreach (w_history[k]) w_history[k] = start;
    warm_up = COEF_DELAY;
  endfunction

  static function longint clamp(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // Register images
  function void write_cfg(bit [31:0] value);
    en = value[0];
    radius = (value[7:4] > RADIUS_MAX) ? RADIUS_MAX : value[7:4];
    step = value[12:8];
    if (!en) clear();
  endfunction

  function void write_freq(bit [31:0] value);
    start = clamp(longint'($signed(value)), W_MAX);
    if (!en) clear();
  endfunction

  function bit [31:0] cfg_word();
    return 32'(en) | (32'(radius) << 4) | (32'(step) << 8);
  endfunction

  function bit [31:0] freq_word();
    return 32'(w);
  endfunction

  static function longint tab(int index);
    int j;
    j = index % 256;
    case (index / 256)
      0: return table_q[j];
      1: return table_q[255-j];
      2: return -table_q[j];
      default: return -table_q[255-j];
    endcase
  endfunction

  static function longint sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // Interpolated coefficient u = (c + j s) / 2^15 of a frequency
  static function void coef(longint freq, output longint c, output longint s);
    longint theta;
    longint f;
    longint b;
    longint s0;
    longint c0;
    int index;
    theta = (freq >>> 6) & ((64'sd1 << 18) - 1);
    index = int'(theta >> 8);
    f = (theta & 255) - 128;
    b = (f * 51472) >>> 9;
    s0 = tab(index);
    c0 = tab((index + 256) % 1024);
    c = sat16((c0 * (64'sd1 << 22) - b * s0 + (64'sd1 << 23)) >>> 24);
    s = sat16((s0 * (64'sd1 << 22) + b * c0 + (64'sd1 << 23)) >>> 24);
  endfunction

  static function longint trunc_shift(longint value, int shift);
    if (value >= 0) return value >>> shift;
    return -((-value) >>> shift);
  endfunction

  static function bit fits(longint value, int width);
    return value >= -(64'sd1 <<< (width - 1)) && value < (64'sd1 <<< (width - 1));
  endfunction

  // One non-erased sample (units of 2^-10 level) through the notch
  function void process(inout int x_i, inout int x_q);
    longint c;
    longint s;
    longint pf_i;
    longint pf_q;
    longint p_i;
    longint p_q;
    longint e_i;
    longint e_q;
    longint g;
    if (!en) begin
      clear();
      return;
    end
    if (warm_up > 0) begin
      warm_up--;
      return;
    end

    coef(w_history[COEF_DELAY-1], c, s);
    pf_i = c * t_i - s * t_q;
    pf_q = c * t_q + s * t_i;
    p_i = pf_i >>> 20;
    p_q = pf_q >>> 20;
    e_i = clamp(longint'(x_i) - p_i, 32767);
    e_q = clamp(longint'(x_q) - p_q, 32767);
    if (!fits(p_i, 17) || !fits(p_q, 17)) range_errors++;

    t_i = trunc_shift(pf_i * (64'sd1 << radius) - pf_i + longint'(x_i) * (64'sd1 << 20), 15 + radius);
    t_q = trunc_shift(pf_q * (64'sd1 << radius) - pf_q + longint'(x_q) * (64'sd1 << 20), 15 + radius);
    if (!fits(t_i, 22) || !fits(t_q, 22)) range_errors++;

    // Frequency step rounded to nearest
    g = longint'(x_q) * p_i - longint'(x_i) * p_q;
    if (step > 0) g += 64'sd1 <<< (step - 1);
    w = clamp(w + (g >>> step), W_MAX);
    for (int k = COEF_DELAY - 1; k > 0; k--) w_history[k] = w_history[k-1];
    w_history[0] = w;

    x_i = int'(e_i);
    x_q = int'(e_q);
  endfunction
endclass

class grd_port_model;
  int unsigned port;

  // Settings
  bit          dc_en;
  int unsigned dc_shift;
  bit          blank_en;
  int unsigned blank_thr;
  int unsigned hist_window;
  grd_notch_model notch[NOTCHES];

  // Ingest state
  int          dc_i;
  int          dc_q;
  bit          up;
  longint unsigned w;

  // Counters and status
  int unsigned drop_count;
  int unsigned blank_count;
  int unsigned down_count;
  bit          overflow;
  bit          discontinuity;
  bit          drift;

  // Write index at each up and each down, oldest first
  longint unsigned up_index[$];
  longint unsigned down_index[$];

  // Histogram
  int unsigned hist_count[HIST_BINS];
  int unsigned hist_bank[HIST_BINS];
  int unsigned hist_fill;
  int unsigned hist_seq;

  // Written samples, oldest first
  grd_buf_write_t written[$];

  function new(int unsigned port);
    this.port = port;
    foreach (notch[k]) notch[k] = new();
    reset();
  endfunction

  function void reset();
    dc_en = 0;
    dc_shift = 0;
    blank_en = 0;
    blank_thr = 0;
    hist_window = 0;
    dc_i = 0;
    dc_q = 0;
    up = 0;
    w = 0;
    drop_count = 0;
    blank_count = 0;
    down_count = 0;
    overflow = 0;
    discontinuity = 0;
    drift = 0;
    up_index.delete();
    down_index.delete();
    foreach (hist_count[k]) begin
      hist_count[k] = 0;
      hist_bank[k] = 0;
    end
    hist_fill = 0;
    hist_seq = 0;
    written.delete();
    foreach (notch[k]) notch[k].reset();
  endfunction

  // Register images
  function void set_port_ctrl(bit [31:0] value);
    dc_en = value[0];
    dc_shift = value[7:4];
    blank_en = value[8];
    if (!dc_en) begin
      dc_i = 0;
      dc_q = 0;
    end
  endfunction

  function void set_hist_window(bit [31:0] value);
    hist_window = value[23:0];
  endfunction

  static function int level(bit [3:0] code);
    return 2 * int'(code) - 15;
  endfunction

  // 16-bit signed wrap of the DC register
  static function int wrap16(int value);
    bit [15:0] bits;
    bits = value[15:0];
    return int'($signed(bits));
  endfunction

  static function bit [3:0] requant(int y);
    int q;
    q = (y + 16384) >>> 11;
    if (q < 0) q = 0;
    if (q > 15) q = 15;
    return q[3:0];
  endfunction

  static function int iabs(int value);
    return (value < 0) ? -value : value;
  endfunction

  // Port going down and coming up at time-base value t
  function void go_down(bit drifted = 0);
    foreach (notch[k]) notch[k].clear();
    if (up) begin
      up = 0;
      discontinuity = 1;
      down_count++;
      down_index.push_back(w);
      if (drifted) drift = 1;
    end
  endfunction

  // The buffer word holding the come-up index is started with erased samples below it. A port
  // that comes up behind its old write index writes those indexes again, so the samples it held
  // there are forgotten. A come-up of a port that is up only starts a new period.
  function void come_up(longint unsigned t);
    smp_t erased;
    longint unsigned word_start;
    foreach (notch[k]) notch[k].clear();
    if (up) down_index.push_back(w);
    up = 1;
    w = t;
    up_index.push_back(t);
    word_start = t & ~64'(WORD_SAMPLES - 1);
    while (written.size() != 0 && written[$].index >= word_start) void'(written.pop_back());
    erased = '0;
    erased.erased = 1'b1;
    for (longint unsigned index = word_start; index < t; index++) push_written(index, erased);
  endfunction

  // The design places a port that comes up to within one sample of T. Once its write index has
  // been read, the samples of the current period move by the difference.
  function void shift_period(longint delta);
    grd_buf_write_t moved[$];
    longint unsigned first;
    if (delta == 0 || up_index.size() == 0) return;
    first = up_index[$];
    while (written.size() != 0 && written[$].index >= first) moved.push_front(written.pop_back());
    while (written.size() != 0 && longint'(written[$].index) >= longint'(first) + delta) void'(written.pop_back());
    foreach (moved[k]) begin
      moved[k].index = 64'(longint'(moved[k].index) + delta);
      written.push_back(moved[k]);
    end
    up_index[$] = 64'(longint'(first) + delta);
    w = 64'(longint'(w) + delta);
  endfunction

  // Index at which the port came up for the first period in which its write index reached index
  function bit up_when_reached(longint unsigned index, output longint unsigned up_at);
    up_at = 0;
    foreach (up_index[k]) begin
      longint unsigned reached;
      reached = (k < down_index.size()) ? down_index[k] : w;
      if (reached >= index) begin
        up_at = up_index[k];
        return 1;
      end
    end
    return 0;
  endfunction

  function bit [31:0] status_word();
    return {28'h0, drift, discontinuity, overflow, up};
  endfunction

  function void push_written(longint unsigned index, smp_t sample);
    grd_buf_write_t entry;
    entry.index = index;
    entry.sample = sample;
    written.push_back(entry);
  endfunction

  // Erased samples that stand for a run of drops
  function void drops(int unsigned count);
    smp_t erased;
    erased = '0;
    erased.erased = 1'b1;
    if (count == 0) return;
    drop_count += count;
    overflow = 1;
    repeat (count) begin
      push_written(w, erased);
      w++;
    end
  endfunction

  // One real sample through the chain; returns the buffer sample
  function smp_t ingest(bit [3:0] code_i, bit [3:0] code_q);
    int   x_i;
    int   x_q;
    int   y_i;
    int   y_q;
    smp_t out;

    // Histogram of input codes
    if (hist_window != 0) begin
      hist_count[code_i]++;
      hist_count[code_q]++;
      hist_fill++;
      if (hist_fill >= hist_window) begin
        foreach (hist_count[k]) begin
          hist_bank[k] = hist_count[k];
          hist_count[k] = 0;
        end
        hist_fill = 0;
        hist_seq++;
      end
    end

    // DC-offset removal
    x_i = level(code_i);
    x_q = level(code_q);
    if (dc_en) begin
      y_i = 1024 * x_i - dc_i;
      y_q = 1024 * x_q - dc_q;
      dc_i = wrap16(dc_i + (y_i >>> dc_shift));
      dc_q = wrap16(dc_q + (y_q >>> dc_shift));
    end else begin
      y_i = 1024 * x_i;
      y_q = 1024 * x_q;
    end

    // Blanking, then requantization
    out = '0;
    if (blank_en && (iabs(y_i) >= int'(blank_thr) || iabs(y_q) >= int'(blank_thr))) begin
      out.erased = 1'b1;
      blank_count++;
    end else begin
      foreach (notch[k]) notch[k].process(y_i, y_q);
      out.i = requant(y_i);
      out.q = requant(y_q);
    end

    push_written(w, out);
    w++;
    return out;
  endfunction

  function bit [31:0] dc_est();
    bit [15:0] est_i;
    bit [15:0] est_q;
    est_i = dc_i[15:0];
    est_q = dc_q[15:0];
    return {est_q, est_i};
  endfunction

  // Buffer sample of an index, if the model still holds it
  function bit lookup(longint unsigned index, output smp_t sample);
    int lo;
    int hi;
    int mid;
    lo = 0;
    hi = written.size() - 1;
    while (lo <= hi) begin
      mid = (lo + hi) / 2;
      if (written[mid].index == index) begin
        sample = written[mid].sample;
        return 1;
      end
      if (written[mid].index < index) lo = mid + 1;
      else hi = mid - 1;
    end
    sample = '0;
    return 0;
  endfunction
endclass

// Time mark of one port: a rise seen by the first synchronizer flop at edge k flags the sample
// captured at edge k + 2
class grd_mark_model;
  bit level_prev;
  bit rise_1;
  bit rise_2;

  function new();
    level_prev = 0;
    rise_1 = 0;
    rise_2 = 0;
  endfunction

  // Called at every sample edge with the mark level there; returns the flag of that edge's sample
  function bit step(bit level);
    bit flag;
    flag = rise_2;
    rise_2 = rise_1;
    rise_1 = level && !level_prev;
    level_prev = level;
    return flag;
  endfunction
endclass

// Tic and PPS schedule of the time base
class grd_timebase_model;
  bit              tic_en;
  longint unsigned tic_period;
  longint unsigned tic_next;
  int unsigned     tic_count;
  bit              pps_en;
  longint unsigned pps_next;
  longint unsigned pps_width;
  longint unsigned t;
  int unsigned     ref_port;

  function new();
    reset();
  endfunction

  function void reset();
    tic_en = 0;
    tic_period = TIC_MIN;
    tic_next = TIC_MIN;
    tic_count = 0;
    pps_en = 0;
    pps_next = 0;
    pps_width = 3273600;
    t = 0;
    ref_port = 0;
  endfunction

  static function bit tic_period_ok(longint unsigned value);
    return value >= TIC_MIN && value <= TIC_MAX && value % 4 == 0;
  endfunction

  function void set_tic_next(longint unsigned value);
    tic_next = value & ~64'd3;
  endfunction

  // Advance T to a new value (T only moves forward here); returns the tics fired
  function int unsigned advance(longint unsigned new_t);
    int unsigned fired;
    fired = 0;
    if (new_t > t) t = new_t;
    while (tic_en && t >= tic_next) begin
      tic_next += tic_period;
      tic_count++;
      fired++;
    end
    while (pps_en && t >= pps_next + pps_width) pps_next += PPS_PERIOD;
    return fired;
  endfunction

  function bit pps_level();
    return pps_en && t >= pps_next && t < pps_next + pps_width;
  endfunction
endclass

// Port state as the host sees it, with failover of the reference
class grd_frontend_model;
  // With array mode off, a port other than the active reference whose write index is more than
  // DRIFT_LIMIT samples from T goes down with DRIFT
  localparam longint DRIFT_LIMIT = 256;

  grd_port_model     ports[];
  grd_timebase_model timebase;
  int unsigned       num_ports;
  bit                array_on;
  // T of the last reference, held while no port is up
  longint unsigned   t_held;

  function new(int unsigned num_ports);
    this.num_ports = num_ports;
    ports = new[num_ports];
    foreach (ports[p]) ports[p] = new(p);
    timebase = new();
    array_on = 0;
    t_held = 0;
  endfunction

  function void reset();
    foreach (ports[p]) ports[p].reset();
    timebase.reset();
    array_on = 0;
    t_held = 0;
  endfunction

  // Reference in use: the chosen port if up, else the lowest port that is up
  function int active_ref();
    if (timebase.ref_port < num_ports && ports[timebase.ref_port].up) return timebase.ref_port;
    foreach (ports[p]) if (ports[p].up) return p;
    return -1;
  endfunction

  function bit live();
    return active_ref() >= 0;
  endfunction

  // Write index of the active reference
  function longint unsigned time_now();
    int r;
    r = active_ref();
    if (r >= 0) t_held = ports[r].w;
    return t_held;
  endfunction

  // Ports taken down by the drift rule, as a mask
  function bit [7:0] drift_check();
    bit [7:0] downs;
    longint unsigned t;
    int r;
    downs = '0;
    if (array_on) return downs;
    r = active_ref();
    if (r < 0) return downs;
    t = time_now();
    foreach (ports[p])
      if (p != r && ports[p].up && (ports[p].w > t + DRIFT_LIMIT || t > ports[p].w + DRIFT_LIMIT)) begin
        ports[p].go_down(1);
        downs[p] = 1;
      end
    return downs;
  endfunction

  // One sample delivered by port p's FIFO, in time order, with the run of drops it carries. The
  // drops go in as erased samples ahead of it while the port stays up. A down port comes up
  // re-aligned with the sample, and the drops that were not yet written are only counted. The
  // drift rule is applied after every write.
  function bit [7:0] deliver(int p, bit [3:0] code_i, bit [3:0] code_q, int unsigned drop_run = 0);
    bit [7:0] downs;
    smp_t erased;
    downs = '0;
    erased = '0;
    erased.erased = 1'b1;
    ports[p].drop_count += drop_run;
    if (drop_run != 0) ports[p].overflow = 1;
    for (int unsigned k = 0; k < drop_run && ports[p].up; k++) begin
      ports[p].push_written(ports[p].w, erased);
      ports[p].w++;
      downs |= drift_check();
    end
    if (!ports[p].up) ports[p].come_up(time_now());
    void'(ports[p].ingest(code_i, code_q));
    return downs | drift_check();
  endfunction
endclass
