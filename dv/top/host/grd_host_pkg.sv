// Host software models: dump records, NCO bookkeeping and a vector filter
package grd_host_pkg;
  import grd_pkg::*;
  import grd_model_pkg::*;

  localparam real HOST_FS = 32.736e6;
  localparam real HOST_PI = 3.141592653589793;
  localparam real HOST_TWO_POW48 = 281474976710656.0;
  localparam real HOST_CHIP_HZ = 1.023e6;
  localparam real HOST_L1_HZ = 1575.42e6;
  localparam real HOST_C = 299792458.0;
  localparam real HOST_CODE_M = HOST_C / HOST_CHIP_HZ;
  localparam real HOST_CARR_M = HOST_C / HOST_L1_HZ;
  localparam int HOST_REC_BYTES = DUMP_BEATS * AXI_DATA_W / 8;

  typedef bit [AXI_DATA_W-1:0] grd_host_beat_t;
  typedef grd_host_beat_t grd_host_beats_t[DUMP_BEATS];

  // Loop flags of beat 13
  localparam int LFLAG_FLL = 0;
  localparam int LFLAG_JUMP = 1;
  localparam int LFLAG_CORRECTION = 2;
  localparam int LFLAG_SPACING = 3;
  localparam int LFLAG_VECTOR = 4;

  // Wrap into [-half, half)
  function automatic real host_wrap(real x, real period);
    return x - period * $floor(x / period + 0.5);
  endfunction

  function automatic real host_abs(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // Costas arctangent, insensitive to data bit flips, in cycles
  function automatic real host_costas(real i, real q);
    if (i == 0.0) return (q == 0.0) ? 0.0 : ((q > 0.0) ? 0.25 : -0.25);
    return $atan(q / i) / (2.0 * HOST_PI);
  endfunction

  function automatic bit [47:0] host_rate_word(real per_sample);
    return 48'(longint'(per_sample * HOST_TWO_POW48));
  endfunction

  function automatic real host_signed48(bit [47:0] value);
    return real'(longint'({{16{value[47]}}, value})) / HOST_TWO_POW48;
  endfunction

  function automatic real host_unsigned48(bit [47:0] value);
    return real'(longint'({16'h0, value})) / HOST_TWO_POW48;
  endfunction

  function automatic grd_cmd_words_t host_cmd(cmd_op_e op, int ch, longint unsigned target,
                                              bit [47:0] carr_rate, bit [47:0] code_rate,
                                              bit [47:0] sc_rate, bit [47:0] carr_phase,
                                              bit [63:0] code_phase, bit [63:0] sc_phase,
                                              bit [3:0] flags = 4'h0);
    grd_cmd_words_t words;
    foreach (words[k]) words[k] = '0;
    words[0] = 32'(op) | (32'(ch) << 8) | (32'(flags) << 16);
    {words[3], words[2]} = target;
    {words[5], words[4]} = 64'(carr_rate);
    {words[7], words[6]} = 64'(code_rate);
    {words[9], words[8]} = 64'(sc_rate);
    {words[11], words[10]} = 64'(carr_phase);
    {words[13], words[12]} = code_phase;
    {words[15], words[14]} = sc_phase;
    return words;
  endfunction

  // One dump record as software reads it from the dump ring
  class grd_host_rec;
    longint unsigned index;
    bit [31:0] epoch;
    int unsigned ch;
    bit [7:0] flags;
    bit [1:0] cfg_ver;
    bit [1:0] track;
    bit [1:0] ctrl;
    int tap_i[TAPS];
    int tap_q[TAPS];
    bit [61:0] code;
    bit [47:0] carr_frac;
    bit [31:0] carr_cycles;
    bit [15:0] sc_count;
    bit [47:0] sc_frac;
    bit [13:0] ovl;
    bit [31:0] loop_word0;
    bit [31:0] loop_word1;
    bit [47:0] carr_rate;
    bit [47:0] code_rate;
    bit [63:0] range;
    bit [15:0] d_code;
    bit [15:0] d_sc;
    bit [15:0] e_p;
    bit [15:0] e_f;
    bit [47:0] r_c;
    bit [47:0] r_k;
    bit [47:0] r_s;
    bit [31:0] theta;
    bit [15:0] delta14;
    bit [31:0] filt;
    bit [27:0] mag[TAPS];
    bit [3:0] prescale;
    bit [63:0] code_step;
    bit [63:0] sc_step;
    bit [7:0] bj_early;
    bit [7:0] bj_late;
    bit [7:0] fll_count;
    bit [4:0] loop_flags;
    bit [10:0] spacing;
    bit [31:0] spacing_filt;
    // Layout faults: bits set outside every field, or a tap not sign-extended
    string layout_error;

    static function grd_host_beat_t defined_mask(int beat);
      grd_host_beat_t m;
      m = '1;
      case (beat)
        0: begin
          m[103] = 0;
          m[127:118] = '0;
        end
        5: m[63:62] = '0;
        6: m[47:46] = '0;
        12: begin
          m[31:28] = '0;
          m[63:60] = '0;
          m[95:92] = '0;
          m[127:124] = '0;
        end
        13: begin
          m[31:28] = '0;
          m[63:60] = '0;
          m[95:92] = '0;
          m[127:125] = '0;
        end
        14: begin
          m[31:11] = '0;
          m[127:64] = '0;
        end
        15: begin
          m[63] = 0;
          m[71:70] = '0;
        end
        default: ;
      endcase
      return m;
    endfunction

    function void unpack(grd_host_beats_t beats);
      layout_error = "";
      index = beats[0][63:0];
      epoch = beats[0][95:64];
      ch = beats[0][102:96];
      flags = beats[0][111:104];
      cfg_ver = beats[0][113:112];
      track = beats[0][115:114];
      ctrl = beats[0][117:116];
      for (int j = 0; j < TAPS; j++) begin
        bit [31:0] vi;
        bit [31:0] vq;
        if (j % 2 == 0) begin
          vi = beats[1+j/2][31:0];
          vq = beats[1+j/2][63:32];
        end else begin
          vi = beats[1+j/2][95:64];
          vq = beats[1+j/2][127:96];
        end
        tap_i[j] = int'($signed(vi));
        tap_q[j] = int'($signed(vq));
        if (vi[31:23] != {9{vi[23]}} || vq[31:23] != {9{vq[23]}})
          layout_error = {layout_error, $sformatf(" tap %0d not sign-extended", j)};
      end
      code = beats[5][61:0];
      carr_frac = beats[5][111:64];
      sc_count = beats[5][127:112];
      carr_cycles = beats[6][31:0];
      ovl = beats[6][45:32];
      sc_frac = beats[6][95:48];
      loop_word0 = beats[6][127:96];
      carr_rate = beats[7][47:0];
      code_rate = beats[7][95:48];
      loop_word1 = beats[7][127:96];
      range = beats[8][63:0];
      d_code = beats[8][79:64];
      d_sc = beats[8][95:80];
      e_p = beats[8][111:96];
      e_f = beats[8][127:112];
      r_c = beats[9][47:0];
      r_k = beats[9][95:48];
      theta = beats[9][127:96];
      r_s = beats[10][47:0];
      delta14 = beats[10][63:48];
      filt = beats[10][95:64];
      mag[0] = beats[10][123:96];
      prescale = beats[10][127:124];
      code_step = beats[11][63:0];
      sc_step = beats[11][127:64];
      for (int j = 1; j <= 4; j++) mag[j] = beats[12][32*(j-1)+:28];
      for (int j = 5; j <= 7; j++) mag[j] = beats[13][32*(j-5)+:28];
      bj_early = beats[13][103:96];
      bj_late = beats[13][111:104];
      fll_count = beats[13][119:112];
      loop_flags = beats[13][124:120];
      spacing = beats[14][10:0];
      spacing_filt = beats[14][63:32];
      for (int b = 0; b < DUMP_BEATS; b++)
        if ((beats[b] & ~defined_mask(b)) != '0)
          layout_error = {layout_error, $sformatf(" beat %0d has bits outside its fields", b)};
    endfunction

    function real tap_mag(int j);
      return $sqrt(real'(tap_i[j]) * real'(tap_i[j]) + real'(tap_q[j]) * real'(tap_q[j]));
    endfunction

    // NCO phases at the dump sample, as reals
    function real code_chips();
      return real'(code[61:48]) + real'(code[47:0]) / HOST_TWO_POW48;
    endfunction

    function real carr_cycles_real();
      return real'($signed(carr_cycles)) + real'(carr_frac) / HOST_TWO_POW48;
    endfunction
  endclass

  // A change of the NCO at one sample: a RATE command or a loop update at a pass start
  typedef struct {
    longint unsigned index;
    bit              is_loop;
    bit [47:0]       carr_rate;
    bit [47:0]       code_rate;
    bit              carr_step_en;
    bit              code_step_en;
    bit [47:0]       carr_step;
    bit [63:0]       code_step;
  } grd_nco_event_t;

  // Software's own account of one channel's carrier and code NCOs. It starts from the START
  // command, adds every accepted RATE and, outside vector control, every loop update that the
  // records report, and checks each record's phases and rates against that account bit for bit.
  class grd_nco_track;
    int unsigned       ch;
    bit [127:0]        span;
    bit                valid;
    longint unsigned   at;
    bit [79:0]         carr;
    bit signed [127:0] code;
    bit [47:0]         carr_cmd;
    bit [47:0]         code_cmd;
    bit [47:0]         carr_loop;
    bit [47:0]         code_loop;
    grd_nco_event_t    events[$];
    int unsigned       checked;

    function new(int unsigned ch);
      this.ch = ch;
      valid = 0;
      checked = 0;
    endfunction

    function void start(grd_cmd_words_t words, int unsigned len);
      span = 128'(len) << 48;
      valid = 1;
      at = {words[3], words[2]};
      carr = {32'h0, words[11][15:0], words[10]};
      code = $signed({64'h0, words[13], words[12]});
      carr_cmd = {words[5][15:0], words[4]};
      code_cmd = {words[7][15:0], words[6]};
      carr_loop = '0;
      code_loop = '0;
      events.delete();
    endfunction

    function void insert(grd_nco_event_t ev);
      int k;
      k = events.size();
      while (k > 0 && events[k-1].index > ev.index) k--;
      events.insert(k, ev);
    endfunction

    function void add_rate(grd_cmd_words_t words);
      grd_nco_event_t ev;
      ev.index = {words[3], words[2]};
      ev.is_loop = 0;
      ev.carr_rate = {words[5][15:0], words[4]};
      ev.code_rate = {words[7][15:0], words[6]};
      ev.carr_step_en = words[0][16];
      ev.code_step_en = words[0][17];
      ev.carr_step = {words[11][15:0], words[10]};
      ev.code_step = {words[13], words[12]};
      insert(ev);
    endfunction

    // Loop terms from the pass start after a record; zero in vector control
    function void add_loop(grd_host_rec rec, bit vector_next);
      grd_nco_event_t ev;
      ev.index = ((rec.index >> 8) + 1) << 8;
      ev.is_loop = 1;
      ev.carr_rate = (vector_next || rec.ctrl == CTRL_VECTOR) ? '0 : rec.r_c;
      ev.code_rate = (vector_next || rec.ctrl == CTRL_VECTOR) ? '0 : rec.r_k;
      ev.carr_step_en = 0;
      ev.code_step_en = !vector_next && rec.ctrl != CTRL_VECTOR && rec.loop_flags[LFLAG_JUMP] &&
                        !rec.flags[DFLAG_COMMIT];
      ev.carr_step = '0;
      ev.code_step = rec.code_step;
      insert(ev);
    endfunction

    static function bit [79:0] sext48(bit [47:0] value);
      return {{32{value[47]}}, value};
    endfunction

    // State at sample m (at or after the anchor), with every change at m applied
    function void project(longint unsigned m, output bit [79:0] carr_o,
                          output bit signed [127:0] code_o, output bit [47:0] carr_rate_o,
                          output bit [47:0] code_rate_o);
      longint unsigned now;
      bit [47:0] cc;
      bit [47:0] kc;
      bit [47:0] cl;
      bit [47:0] kl;
      now = at;
      carr_o = carr;
      code_o = code;
      cc = carr_cmd;
      kc = code_cmd;
      cl = carr_loop;
      kl = code_loop;
      foreach (events[k]) begin
        if (events[k].index > m) break;
        if (events[k].index < now) continue;
        carr_o += sext48(cc + cl) * 80'(events[k].index - now);
        code_o += $signed({80'h0, kc + kl}) * $signed({64'h0, events[k].index - now});
        now = events[k].index;
        if (events[k].is_loop) begin
          cl = events[k].carr_rate;
          kl = events[k].code_rate;
          if (events[k].code_step_en) code_o += $signed({{64{events[k].code_step[63]}}, events[k].code_step});
        end else begin
          if (events[k].carr_step_en) carr_o += sext48(events[k].carr_step);
          if (events[k].code_step_en) code_o += $signed({{64{events[k].code_step[63]}}, events[k].code_step});
          cc = events[k].carr_rate;
          kc = events[k].code_rate;
        end
      end
      carr_o += sext48(cc + cl) * 80'(m - now);
      code_o += $signed({80'h0, kc + kl}) * $signed({64'h0, m - now});
      carr_rate_o = cc + cl;
      code_rate_o = kc + kl;
    endfunction

    // Epoch count and phase within the code of an absolute code position
    function void split(bit signed [127:0] position, output bit [31:0] epoch_o,
                        output bit [61:0] phase_o);
      bit signed [127:0] e;
      bit signed [127:0] s;
      s = $signed(span);
      e = position / s;
      if (position < 0 && e * s != position) e = e - 1;
      epoch_o = 32'(e);
      phase_o = 62'(position - e * s);
    endfunction

    function real code_chips_at(longint unsigned m);
      bit [79:0] c;
      bit signed [127:0] k;
      bit [47:0] r1;
      bit [47:0] r2;
      bit [31:0] e;
      bit [61:0] ph;
      project(m, c, k, r1, r2);
      split(k, e, ph);
      return real'(ph[61:48]) + real'(ph[47:0]) / HOST_TWO_POW48;
    endfunction

    function real carr_abs_at(longint unsigned m);
      bit [79:0] c;
      bit signed [127:0] k;
      bit [47:0] r1;
      bit [47:0] r2;
      project(m, c, k, r1, r2);
      return real'($signed(c[79:48])) + real'(c[47:0]) / HOST_TWO_POW48;
    endfunction

    // Mean over samples a to b - 1 of the carrier (cycles) or code position (chips), relative
    // to the anchor's position, with the changes on the way applied where they fall
    function real mean_rel(longint unsigned a, longint unsigned b, bit code_sel);
      longint unsigned edges[$];
      real sum;
      edges.push_back(a);
      foreach (events[k]) if (events[k].index > a && events[k].index < b) edges.push_back(events[k].index);
      edges.push_back(b);
      sum = 0.0;
      for (int k = 0; k + 1 < edges.size(); k++) begin
        bit [79:0] c;
        bit signed [127:0] pos;
        bit [47:0] rc;
        bit [47:0] rk;
        real start;
        real rate;
        real count;
        project(edges[k], c, pos, rc, rk);
        if (code_sel) begin
          start = real'(pos - code) / HOST_TWO_POW48;
          rate = host_unsigned48(rk);
        end else begin
          start = real'($signed(c - carr)) / HOST_TWO_POW48;
          rate = host_signed48(rc);
        end
        count = real'(edges[k+1] - edges[k]);
        sum += count * start + rate * count * (count - 1.0) / 2.0;
      end
      return sum / real'(b - a);
    endfunction

    // Anchor position as reals (code in chips within the code, carrier in cycles)
    function real anchor_code_chips();
      bit [31:0] e;
      bit [61:0] ph;
      split(code, e, ph);
      return real'(ph[61:48]) + real'(ph[47:0]) / HOST_TWO_POW48;
    endfunction

    function real anchor_carr_cycles();
      return real'($signed(carr[79:48])) + real'(carr[47:0]) / HOST_TWO_POW48;
    endfunction

    // First sample after m at which the code NCO, left alone, starts a new epoch
    function longint unsigned next_epoch(longint unsigned m);
      bit [79:0] c;
      bit signed [127:0] k;
      bit [47:0] r1;
      bit [47:0] r2;
      bit signed [127:0] s;
      bit signed [127:0] e;
      bit signed [127:0] need;
      project(m, c, k, r1, r2);
      s = $signed(span);
      e = k / s;
      if (k < 0 && e * s != k) e = e - 1;
      need = (e + 1) * s - k;
      if (r2 == 0) return m + 64'd1_000_000_000;
      return m + 64'((need + $signed({80'h0, r2}) - 1) / $signed({80'h0, r2}));
    endfunction

    // Compare a record with the account, then move the anchor to it. Returns the differences.
    function string check(grd_host_rec rec);
      bit [79:0] c;
      bit signed [127:0] k;
      bit [47:0] rc;
      bit [47:0] rk;
      bit [31:0] e;
      bit [61:0] ph;
      string s;
      s = "";
      if (!valid) return " no START for the channel";
      if (rec.index < at) return $sformatf(" record at %0d before the anchor %0d", rec.index, at);
      project(rec.index, c, k, rc, rk);
      split(k, e, ph);
      if (c != {rec.carr_cycles, rec.carr_frac})
        s = {s, $sformatf(" carrier %h, account %h", {rec.carr_cycles, rec.carr_frac}, c)};
      if (e != rec.epoch || ph != rec.code)
        s = {s, $sformatf(" code %0d:%h, account %0d:%h", rec.epoch, rec.code, e, ph)};
      if (rc != rec.carr_rate) s = {s, $sformatf(" carrier rate %h, account %h", rec.carr_rate, rc)};
      if (rk != rec.code_rate) s = {s, $sformatf(" code rate %h, account %h", rec.code_rate, rk)};

      // Move on from the record's own values, with the terms as accounted
      begin
        bit [79:0] c2;
        bit signed [127:0] k2;
        bit [47:0] r1;
        bit [47:0] r2;
        longint unsigned now;
        bit [47:0] cc;
        bit [47:0] kc;
        bit [47:0] cl;
        bit [47:0] kl;
        cc = carr_cmd;
        kc = code_cmd;
        cl = carr_loop;
        kl = code_loop;
        while (events.size() != 0 && events[0].index <= rec.index) begin
          if (events[0].is_loop) begin
            cl = events[0].carr_rate;
            kl = events[0].code_rate;
          end else begin
            cc = events[0].carr_rate;
            kc = events[0].code_rate;
          end
          void'(events.pop_front());
        end
        carr_cmd = cc;
        code_cmd = kc;
        carr_loop = cl;
        code_loop = kl;
        at = rec.index;
        carr = {rec.carr_cycles, rec.carr_frac};
        code = $signed({{96{rec.epoch[31]}}, rec.epoch}) * $signed(span) + $signed({66'h0, rec.code});
      end
      checked++;
      return s;
    endfunction
  endclass

  // Vector delay and frequency lock loop over the channels of one port. The state is a
  // position and velocity offset (metres, ECEF-like axes), a clock bias and a clock drift.
  // Each update solves the code and frequency residuals of all channels by least squares and
  // moves the state by fixed gains, like a Kalman filter in its steady state.
  class grd_vector_filter;
    int unsigned n;
    real ux[];
    real uy[];
    real uz[];
    real range0[];
    real range_rate[];
    int unsigned len[];
    real p[3];
    real v[3];
    real b;
    real d;
    real t_state;
    real alpha;
    real beta;
    int unsigned updates;

    function new(int unsigned n, real alpha, real beta);
      this.n = n;
      ux = new[n];
      uy = new[n];
      uz = new[n];
      range0 = new[n];
      range_rate = new[n];
      len = new[n];
      foreach (p[k]) begin
        p[k] = 0.0;
        v[k] = 0.0;
      end
      b = 0.0;
      d = 0.0;
      t_state = 0.0;
      this.alpha = alpha;
      this.beta = beta;
      updates = 0;
    endfunction

    function void set_sat(int s, real az_deg, real el_deg, real range_m, real rate_mps,
                          int unsigned code_len);
      real az;
      real el;
      az = az_deg * HOST_PI / 180.0;
      el = el_deg * HOST_PI / 180.0;
      ux[s] = $cos(el) * $sin(az);
      uy[s] = $cos(el) * $cos(az);
      uz[s] = $sin(el);
      range0[s] = range_m;
      range_rate[s] = rate_mps;
      len[s] = code_len;
    endfunction

    // Pseudorange of satellite s at time t for a receiver offset, bias and drift
    function real pseudorange(int s, real t, real pos[3], real bias);
      return range0[s] + range_rate[s] * t - (ux[s] * pos[0] + uy[s] * pos[1] + uz[s] * pos[2]) + bias;
    endfunction

    function real rho_hat(int s, real t);
      real pos[3];
      for (int k = 0; k < 3; k++) pos[k] = p[k] + v[k] * (t - t_state);
      return pseudorange(s, t, pos, b + d * (t - t_state));
    endfunction

    function real rho_rate_hat(int s);
      return range_rate[s] - (ux[s] * v[0] + uy[s] * v[1] + uz[s] * v[2]) + d;
    endfunction

    // Code phase in chips (unwrapped), carrier Doppler and chip rate that the state predicts
    function real code_hat(int s, real t);
      return HOST_CHIP_HZ * t - rho_hat(s, t) / HOST_CODE_M;
    endfunction

    function real freq_hat(int s);
      return -rho_rate_hat(s) / HOST_CARR_M;
    endfunction

    function real chip_rate_hat(int s);
      return HOST_CHIP_HZ - rho_rate_hat(s) / HOST_CODE_M;
    endfunction

    function void propagate(real t);
      for (int k = 0; k < 3; k++) p[k] += v[k] * (t - t_state);
      b += d * (t - t_state);
      t_state = t;
    endfunction

    // Solve the 4x4 normal equations by Gauss-Jordan elimination with pivoting
    static function bit solve4(real a_in[4][4], real y_in[4], output real x[4]);
      real a[4][5];
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) a[r][c] = a_in[r][c];
        a[r][4] = y_in[r];
      end
      for (int c = 0; c < 4; c++) begin
        int pivot;
        real best;
        pivot = c;
        best = (a[c][c] < 0.0) ? -a[c][c] : a[c][c];
        for (int r = c + 1; r < 4; r++)
          if (((a[r][c] < 0.0) ? -a[r][c] : a[r][c]) > best) begin
            best = (a[r][c] < 0.0) ? -a[r][c] : a[r][c];
            pivot = r;
          end
        if (best < 1.0e-12) return 0;
        if (pivot != c)
          for (int k = 0; k < 5; k++) begin
            real tmp;
            tmp = a[c][k];
            a[c][k] = a[pivot][k];
            a[pivot][k] = tmp;
          end
        for (int r = 0; r < 4; r++)
          if (r != c) begin
            real f;
            f = a[r][c] / a[c][c];
            for (int k = c; k < 5; k++) a[r][k] -= f * a[c][k];
          end
      end
      for (int r = 0; r < 4; r++) x[r] = a[r][4] / a[r][r];
      return 1;
    endfunction

    // Least-squares corrections from range residuals (m) and range-rate residuals (m/s)
    function bit update(real rho_res[], real rate_res[], bit used[]);
      real hth[4][4];
      real hy1[4];
      real hy2[4];
      real dx1[4];
      real dx2[4];
      int count;
      foreach (hth[r, c]) hth[r][c] = 0.0;
      foreach (hy1[r]) begin
        hy1[r] = 0.0;
        hy2[r] = 0.0;
      end
      count = 0;
      for (int s = 0; s < n; s++) begin
        real h[4];
        if (!used[s]) continue;
        count++;
        h[0] = -ux[s];
        h[1] = -uy[s];
        h[2] = -uz[s];
        h[3] = 1.0;
        for (int r = 0; r < 4; r++) begin
          for (int c = 0; c < 4; c++) hth[r][c] += h[r] * h[c];
          hy1[r] += h[r] * rho_res[s];
          hy2[r] += h[r] * rate_res[s];
        end
      end
      if (count < 4) return 0;
      if (!solve4(hth, hy1, dx1) || !solve4(hth, hy2, dx2)) return 0;
      for (int k = 0; k < 3; k++) begin
        p[k] += alpha * dx1[k];
        v[k] += beta * dx2[k];
      end
      b += alpha * dx1[3];
      d += beta * dx2[3];
      updates++;
      return 1;
    endfunction
  endclass

endpackage
