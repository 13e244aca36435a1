// Correlation-level plant for the loop engine testbench
package grd_plant_pkg;
  import grd_pkg::*;

  localparam real SAMPLE_RATE = 32.736e6;
  localparam real CARRIER_RATIO = 1540.0;
  localparam real PHASE_ONE = 281474976710656.0;
  localparam real TWO_PI = 6.283185307179586;
  localparam int EPOCH_SAMPLES = 32736;
  localparam int BLOCK = 256;
  localparam int CODE_LEN = 1023;
  localparam longint unsigned CODE_RATE_NOMINAL = 64'd1 << 43;

  // Surface grid, as plant_gen.py writes it
  localparam int TC_POINTS = 513;
  localparam int TS_POINTS = 128;
  localparam real TC_FIRST = -2.0;
  localparam real TS_FIRST = -0.5;
  localparam real GRID_STEP = 1.0 / 128.0;
  localparam int KINDS = 3;

  // Tap noise per component of a full 1 ms dump at SHIFT 0: 32,736 samples with
  // about 6 levels rms of noise, times 15 from the wipe-off table
  localparam real NOISE_PER_DUMP = 16384.0;

  // Noise factors per channel: the tap table's and one per reachable spacing
  localparam int MAX_FACTORS = 8;

  // Band-limited surfaces q(tc, ts) of BPSK, sine and cosine BOC(1,1)
  class grd_plant_surface;
    real grid[KINDS][TC_POINTS * TS_POINTS];

    function bit load(string folder);
      string names[KINDS] = '{"bpsk", "boc_sin", "boc_cos"};
      for (int k = 0; k < KINDS; k++) begin
        int fd;
        int rows;
        bit [63:0] bits;
        fd = $fopen({folder, "/q_", names[k], ".hex"}, "r");
        if (fd == 0) return 0;
        rows = (k == 0) ? TC_POINTS : TC_POINTS * TS_POINTS;
        for (int i = 0; i < rows; i++) begin
          if ($fscanf(fd, "%h", bits) != 1) begin
            $fclose(fd);
            return 0;
          end
          if (k != 0) grid[k][i] = $bitstoreal(bits);
          else for (int j = 0; j < TS_POINTS; j++) grid[k][i*TS_POINTS+j] = $bitstoreal(bits);
        end
        rows = $fscanf(fd, "%h", bits);
        $fclose(fd);
        if (rows == 1) return 0;
      end
      return 1;
    endfunction

    // Bilinear lookup, zero beyond the code-delay range, periodic in ts
    function real value(int kind, real tc, real ts);
      real x;
      real y;
      real fx;
      real fy;
      int  i;
      int  j;
      int  k;
      x = (tc - TC_FIRST) / GRID_STEP;
      if (x < 0.0 || x > real'(TC_POINTS - 1)) return 0.0;
      i = int'($floor(x));
      if (i > TC_POINTS - 2) i = TC_POINTS - 2;
      fx = x - real'(i);
      y  = (ts - TS_FIRST) / GRID_STEP;
      y  = y - real'(TS_POINTS) * $floor(y / real'(TS_POINTS));
      j  = int'($floor(y));
      fy = y - real'(j);
      j  = j % TS_POINTS;
      k  = (j + 1) % TS_POINTS;
      return (1.0 - fx) * ((1.0 - fy) * grid[kind][i*TS_POINTS+j] + fy * grid[kind][i*TS_POINTS+k])
          + fx * ((1.0 - fy) * grid[kind][(i+1)*TS_POINTS+j] + fy * grid[kind][(i+1)*TS_POINTS+k]);
    endfunction
  endclass

  // One channel's case: signal, mode, loop words, dynamics, multipath and taps
  class grd_plant_case;
    int                     id;
    int                     ch;
    string                  name;
    int                     kind;
    int                     ratio;
    track_mode_e            track;
    bit              [31:0] loop0;
    bit              [31:0] loop1;
    bit              [31:0] loop2;
    bit              [31:0] loop3;
    real                    cn0;
    longint unsigned        seed;
    real                    carr_cmd_hz;
    real                    doppler;
    real                    doppler_rate;
    real                    doppler_jerk;
    real                    phase0;
    real                    code_err0;
    real                    mp_delay;
    real                    mp_amp;
    real                    mp_phase;
    bit                     accuracy;
    int                     warmup;
    int                     updates;
    int                     code_ofs      [       TAPS];
    int                     sc_ofs        [       TAPS];
    int                     factors;
    int                     factor_spacing[MAX_FACTORS];
    real                    chol          [MAX_FACTORS] [TAPS][TAPS];

    function int factor_of(int spacing);
      for (int f = 0; f < factors; f++) if (factor_spacing[f] == spacing) return f;
      return -1;
    endfunction
  endclass

  // Case list and loop profiles from cases.txt
  class grd_plant_cases;
    grd_plant_case        cases  [            $];
    bit            [31:0] profile[LOOP_PROFILES] [LOOP_PROFILE_WORDS];

    function grd_plant_case find(int id);
      foreach (cases[i]) if (cases[i].id == id) return cases[i];
      return null;
    endfunction

    function bit load(string path);
      int fd;
      string kind;
      string text;
      int id;
      int number[5];
      real value[9];
      bit [31:0] word;
      grd_plant_case c;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      foreach (profile[k, w]) profile[k][w] = '0;
      forever begin
        if ($fscanf(fd, "%s", kind) != 1) begin
          $fclose(fd);
          return 0;
        end
        if (kind == "end") break;
        if ($fscanf(fd, "%d", id) != 1) break;
        case (kind)
          "profile":
          for (int w = 0; w < LOOP_PROFILE_WORDS; w++) begin
            if ($fscanf(fd, "%h", word) != 1) return 0;
            profile[id][w] = word;
          end
          "case": begin
            c = new();
            c.id = id;
            c.factors = 0;
            if ($fscanf(fd, "%s", text) != 1) return 0;
            c.name = text;
            for (int i = 0; i < 5; i++) begin
              if ($fscanf(fd, "%d", number[i]) != 1) return 0;
            end
            c.kind  = number[0];
            c.ratio = number[1];
            c.track = track_mode_e'(number[2]);
            c.loop0 = number[3];
            c.loop1 = number[4];
            if ($fscanf(fd, "%f %d", value[0], c.seed) != 2) return 0;
            c.cn0 = value[0];
            for (int i = 0; i < 9; i++) begin
              if ($fscanf(fd, "%f", value[i]) != 1) return 0;
            end
            c.carr_cmd_hz = value[0];
            c.doppler = value[1];
            c.doppler_rate = value[2];
            c.doppler_jerk = value[3];
            c.phase0 = value[4];
            c.code_err0 = value[5];
            c.mp_delay = value[6];
            c.mp_amp = value[7];
            c.mp_phase = value[8];
            for (int i = 0; i < 3; i++) begin
              if ($fscanf(fd, "%d", number[i]) != 1) return 0;
            end
            c.accuracy = number[0] != 0;
            c.warmup   = number[1];
            c.updates  = number[2];
            if ($fscanf(fd, "%d %h %h", c.ch, c.loop2, c.loop3) != 3) return 0;
            cases.push_back(c);
          end
          "taps": begin
            c = find(id);
            if (c == null) return 0;
            for (int j = 0; j < TAPS; j++) begin
              if ($fscanf(fd, "%d %d", number[0], number[1]) != 2) return 0;
              c.code_ofs[j] = number[0];
              c.sc_ofs[j]   = number[1];
            end
          end
          "chol": begin
            c = find(id);
            if (c == null || c.factors == MAX_FACTORS || $fscanf(fd, "%d", number[0]) != 1)
              return 0;
            c.factor_spacing[c.factors] = number[0];
            for (int i = 0; i < TAPS; i++)
            for (int j = 0; j < TAPS; j++) begin
              value[0] = 0.0;
              if (j <= i && $fscanf(fd, "%f", value[0]) != 1) return 0;
              c.chol[c.factors][i][j] = value[0];
            end
            c.factors++;
          end
          default: return 0;
        endcase
      end
      $fclose(fd);
      return cases.size() > 0;
    endfunction
  endclass

  // Normal deviates shared with the double-precision loops: splitmix64 at a
  // counter, then Box-Muller, so both sides draw the same noise for a dump
  function automatic bit [63:0] splitmix(bit [63:0] z);
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic void normals(longint unsigned seed, longint unsigned dump, output real w[16]);
    localparam bit [63:0] GOLDEN = 64'h9E37_79B9_7F4A_7C15;
    bit [63:0] base;
    real u[16];
    base = splitmix(seed + GOLDEN);
    for (int k = 0; k < 16; k++)
    u[k] = (real'(splitmix(base + (64'(16 * dump) + 64'(k + 1)) * GOLDEN) >> 11) + 0.5) *
        2.0 ** -53;
    for (int m = 0; m < 8; m++) begin
      real radius;
      radius   = $sqrt(-2.0 * $ln(u[2*m]));
      w[2*m]   = radius * $cos(TWO_PI * u[2*m+1]);
      w[2*m+1] = radius * $sin(TWO_PI * u[2*m+1]);
    end
  endfunction

  // Integration over one stretch of samples with constant rates
  typedef struct {
    real length;
    real mean_code;
    real mean_sc;
    real rot_i;
    real rot_q;
    int  spacing;
  } grd_plant_segment_t;

  // One channel: the true signal as errors against the NCOs, the NCOs as
  // the engine runs them, and the update waiting for the next pass start
  class grd_loop_plant;
    grd_plant_case           c;
    grd_plant_surface        surface;
    bit               [79:0] carr;
    longint unsigned         code;
    bit               [31:0] epoch;
    bit               [31:0] dump_epoch;
    bit               [ 1:0] version;
    bit               [63:0] sc;
    bit               [47:0] carr_cmd;
    bit               [47:0] code_cmd;
    bit               [47:0] sc_cmd;
    bit               [47:0] carr_loop;
    bit               [47:0] code_loop;
    bit               [47:0] sc_loop;
    int                      spacing;
    longint unsigned         last_dump;
    longint unsigned         dumps;
    bit                      pending;
    loop_upd_t               update;
    int                      updates_seen;
    int                      records_seen;
    bit                      stopped;
    real                     err_code;
    real                     err_sc;
    real                     err_carr;
    real                     amplitude;
    real                     noise_scale;
    real                     acc          [TAPS][2];
    // Set when the plant meets a case it does not model
    string                   fault;

    function new(grd_plant_case c, grd_plant_surface surface, bit [1:0] version = '0);
      longint carr_word;
      this.c = c;
      this.surface = surface;
      carr_word = longint'($floor(c.carr_cmd_hz / SAMPLE_RATE * PHASE_ONE + 0.5));
      carr_cmd = 48'(carr_word);
      code_cmd =
          48'(CODE_RATE_NOMINAL + 64'(longint'($floor(real'(carr_word) / CARRIER_RATIO + 0.5))));
      sc_cmd = 48'(c.ratio * code_cmd);
      carr_loop = '0;
      code_loop = '0;
      sc_loop = '0;
      carr = '0;
      code = 0;
      epoch = 0;
      dump_epoch = 0;
      this.version = version;
      sc = '0;
      spacing = 0;
      last_dump = 0;
      dumps = 0;
      pending = 0;
      updates_seen = 0;
      records_seen = 0;
      stopped = 0;
      err_code = c.code_err0;
      err_sc = c.ratio * c.code_err0;
      err_carr = c.phase0;
      noise_scale = NOISE_PER_DUMP / $sqrt(real'(EPOCH_SAMPLES));
      amplitude = noise_scale * $sqrt(2.0 * 10.0 ** (c.cn0 / 10.0) / SAMPLE_RATE);
      fault = "";
    endfunction

    function bit de();
      return c.track == TRACK_DE;
    endfunction

    static function real signed48(bit [47:0] value);
      return real'(longint'($signed(value)));
    endfunction

    function bit [47:0] code_rate();
      return code_cmd + code_loop;
    endfunction

    // Epoch-extended code phase; the chip phase may run past LEN inside a segment
    function bit [63:0] code_ext();
      return 64'(epoch) * (64'(CODE_LEN) << 48) + code;
    endfunction

    function void slave_subcarrier();
      if (!de()) sc = 64'(c.ratio) * code_ext();
    endfunction

    // True Doppler in carrier cycles from sample a to sample b
    function real doppler_cycles(longint unsigned a, longint unsigned b);
      real t0;
      real t1;
      real dt;
      t0 = real'(a) / SAMPLE_RATE;
      t1 = real'(b) / SAMPLE_RATE;
      dt = t1 - t0;
      return c.doppler * dt + c.doppler_rate * dt * (t1 + t0) / 2.0
          + c.doppler_jerk * dt * (t1 * t1 + t1 * t0 + t0 * t0) / 6.0;
    endfunction

    // Run the NCOs and the errors from sample a to b at the rates in use
    function grd_plant_segment_t segment(longint unsigned a, longint unsigned b);
      grd_plant_segment_t s;
      real length;
      real cycles;
      real d_code;
      real d_sc;
      real d_carr;
      real angle;
      real fade;
      bit [47:0] carr_rate;
      bit [47:0] sc_rate;
      length = real'(b - a);
      cycles = doppler_cycles(a, b);
      carr_rate = carr_cmd + carr_loop;
      sc_rate = sc_cmd + sc_loop;
      d_code = -(real'(code_rate()) - real'(CODE_RATE_NOMINAL)) * length / PHASE_ONE + cycles / CARRIER_RATIO;
      if (de())
        d_sc = -(real'(sc_rate) - real'(c.ratio) * real'(CODE_RATE_NOMINAL)) * length / PHASE_ONE
            + real'(c.ratio) * cycles / CARRIER_RATIO;
      else d_sc = real'(c.ratio) * d_code;
      d_carr = cycles - signed48(carr_rate) * length / PHASE_ONE;
      s.length = length;
      s.mean_code = err_code + d_code / 2.0;
      s.mean_sc = err_sc + d_sc / 2.0;
      angle = TWO_PI * (err_carr + d_carr / 2.0);
      fade = (d_carr == 0.0) ? 1.0 : $sin(TWO_PI / 2.0 * d_carr) / (TWO_PI / 2.0 * d_carr);
      s.rot_i = fade * $cos(angle);
      s.rot_q = fade * $sin(angle);
      s.spacing = spacing;
      err_code += d_code;
      err_sc += d_sc;
      err_carr += d_carr;
      err_carr -= $floor(err_carr + 0.5);

      carr += {{32{carr_rate[47]}}, carr_rate} * 80'(b - a);
      code += 64'(code_rate()) * (b - a);
      if (de()) sc += 64'(sc_rate) * (b - a);
      else slave_subcarrier();
      return s;
    endfunction

    // The last dump's update, applied at the pass start after it
    function void apply_update();
      if (!pending) return;
      pending = 0;
      if (update.rate_en) begin
        carr_loop = update.carr_rate_loop;
        code_loop = update.code_rate_loop;
        sc_loop   = update.sc_rate_loop;
      end
      if (update.step_en) begin
        longint step;
        carr += {{32{update.carr_step[47]}}, update.carr_step};
        err_carr -= signed48(update.carr_step) / PHASE_ONE;
        step = longint'(update.code_step);
        if (step > (longint'(1) <<< 49) || step < -(longint'(1) <<< 49))
          fault = $sformatf("a code step of %0d beyond two chips", step);
        if (step != 0) begin
          // A backward step across the epoch takes the epoch count back, so the
          // integration runs to the next epoch after the one it started at
          code = 64'(longint'(code) + step);
          if (longint'(code) < 0) begin
            code += 64'(CODE_LEN) << 48;
            epoch--;
          end else if (code >= 64'(CODE_LEN) << 48) begin
            fault = "a forward code step across an epoch";
          end
          err_code -= real'(step) / PHASE_ONE;
          slave_subcarrier();
        end
        if (de()) begin
          sc += update.sc_step;
          err_sc -= real'(longint'(update.sc_step)) / PHASE_ONE;
        end
      end
      if (update.spacing_en) spacing = int'(update.spacing);
    endfunction

    // Code offset of tap j in 2^-8 chip under the loop engine's spacing
    function int tap_code_ofs(int j, int spacing_now);
      if (de() && spacing_now != 0 && j >= 1 && j <= 4 && c.code_ofs[j] != 0)
        return (c.code_ofs[j] > 0) ? spacing_now : -spacing_now;
      return c.code_ofs[j];
    endfunction

    // Noiseless taps of one segment, per unit amplitude and sample
    function void correlate(grd_plant_segment_t s);
      real ratio;
      real path_i;
      real path_q;
      ratio  = (c.ratio > 0) ? real'(c.ratio) : 1.0;
      path_i = c.mp_amp * $cos(TWO_PI * c.mp_phase);
      path_q = c.mp_amp * $sin(TWO_PI * c.mp_phase);
      for (int j = 0; j < TAPS; j++) begin
        real tc;
        real ts;
        real direct;
        real delayed;
        real re;
        real im;
        tc = s.mean_code - real'(tap_code_ofs(j, s.spacing)) / 256.0;
        ts = (s.mean_sc - real'(c.sc_ofs[j]) / 256.0) / ratio;
        direct = surface.value(c.kind, tc, ts);
        delayed = (c.mp_amp == 0.0) ? 0.0 : surface.value(c.kind, tc - c.mp_delay, ts - c.mp_delay);
        re = direct + path_i * delayed;
        im = path_q * delayed;
        acc[j][0] += s.length * (s.rot_i * re - s.rot_q * im);
        acc[j][1] += s.length * (s.rot_i * im + s.rot_q * re);
      end
    endfunction

    static function bit [ACC_W-1:0] tap_value(real x);
      longint v;
      v = longint'(x);
      if (v > (longint'(1) <<< (ACC_W - 1)) - 1) v = (longint'(1) <<< (ACC_W - 1)) - 1;
      if (v < -(longint'(1) <<< (ACC_W - 1))) v = -(longint'(1) <<< (ACC_W - 1));
      return ACC_W'(v);
    endfunction

    // Next dump: the rest of the pass at the old rates, the update, then
    // the new rates up to the code epoch
    function dump_t next_dump();
      dump_t d;
      grd_plant_segment_t first;
      grd_plant_segment_t second;
      longint unsigned pass_start;
      longint unsigned epoch_at;
      longint unsigned remaining;
      real total;
      real sigma;
      real w[16];
      int factor;

      pass_start = (last_dump / BLOCK + 1) * BLOCK;
      first = segment(last_dump, pass_start);
      apply_update();
      if (64'(code_rate()) == 0 || code >= (64'(CODE_LEN) << 48) || epoch + 1 < dump_epoch)
        fault = "no epoch ahead of the pass start";
      remaining = 64'(dump_epoch + 1 - epoch) * (64'(CODE_LEN) << 48) - code;
      epoch_at = pass_start + (remaining + 64'(code_rate()) - 1) / 64'(code_rate());
      second = segment(pass_start, epoch_at);
      code -= 64'(dump_epoch + 1 - epoch) * (64'(CODE_LEN) << 48);
      epoch = dump_epoch + 1;
      dump_epoch = epoch;
      slave_subcarrier();

      foreach (acc[j, k]) acc[j][k] = 0.0;
      correlate(first);
      correlate(second);
      total = first.length + second.length;
      sigma = noise_scale * $sqrt(total);
      normals(c.seed, dumps, w);
      factor = c.factor_of(spacing);
      if (factor < 0) begin
        fault  = $sformatf("no noise factor for spacing %0d", spacing);
        factor = 0;
      end

      d = '0;
      for (int j = 0; j < TAPS; j++) begin
        real n_i;
        real n_q;
        n_i = 0.0;
        n_q = 0.0;
        for (int k = 0; k <= j; k++) begin
          n_i += c.chol[factor][j][k] * w[k];
          n_q += c.chol[factor][j][k] * w[8+k];
        end
        d.taps[j][0] = tap_value(amplitude * acc[j][0] + sigma * n_i);
        d.taps[j][1] = tap_value(amplitude * acc[j][1] + sigma * n_q);
        d.tap_code_ofs[j] = TAP_OFS_W'(c.code_ofs[j]);
      end
      d.index = epoch_at;
      d.epoch = epoch;
      d.ch = CH_W'(c.ch);
      d.flags[DFLAG_FIRST] = dumps == 0;
      d.cfg_ver = version;
      d.track = c.track;
      d.ctrl = CTRL_SCALAR;
      d.code_chip = CHIP_W'(code >> 48);
      d.code_phase = code[47:0];
      d.carr_cycles = carr[79:48];
      d.carr_phase = carr[47:0];
      d.sc_count = sc[63:48];
      d.sc_phase = sc[47:0];
      d.carr_rate = carr_cmd + carr_loop;
      d.code_rate = code_rate();
      d.loop_cfg[0] = c.loop0;
      d.loop_cfg[1] = c.loop1;
      d.loop_cfg[2] = c.loop2;
      d.loop_cfg[3] = c.loop3;
      d.boc_ratio = BOC_W'(c.ratio);
      d.code_len = CODE_LEN_W'(CODE_LEN);
      last_dump = epoch_at;
      dumps++;
      return d;
    endfunction

    // Update returned for the last dump, applied at the next pass start
    function void take_update(loop_upd_t u);
      update  = u;
      pending = 1;
    endfunction

    // Error of the combined range C_ext + rho / R in chips, from the record's
    // residual and the code error at its dump. The code phase is the range for BPSK.
    function real range_error(bit [63:0] rho, real code_error);
      if (c.ratio == 0) return code_error;
      return code_error - real'(longint'(rho)) / PHASE_ONE / real'(c.ratio);
    endfunction
  endclass

endpackage
