// Dump streams and loop profiles for the loop engine testbench
package tb_loop_pkg;
  import grd_pkg::*;
  import grd_model_pkg::*;

  localparam real TWO_PI = 6.283185307179586;

  // How the taps of a dump are drawn
  typedef enum int {
    TAPS_SIGNAL,
    TAPS_PHASOR,
    TAPS_UNIFORM,
    TAPS_SMALL,
    TAPS_EXTREME,
    TAPS_ZERO
  } tap_style_e;

  localparam int STYLES = 6;

  // Knobs of one case
  class loop_knobs;
    int       style_weight     [STYLES];
    int       track_weight     [     3];
    int       ctrl_weight      [     3];
    int       pct_restart;
    int       pct_track_switch;
    int       pct_ctrl_switch;
    int       pct_loop_change;
    int       pct_odd_offsets;
    int       pct_big_delta;
    int       pct_opts         [     7];
    bit [7:0] profiles;
    // Lock supervisor stimulus: meaningful CFG_LOOP2 and CFG_LOOP3, epochs one apart with an
    // overlay index, data bits, strong side taps in TRACK_DE and channels without a signal
    bit       lock_words;
    int       pct_side_peak;
    int       pct_no_signal;

    function new();
      foreach (style_weight[s]) style_weight[s] = 1;
      style_weight[TAPS_SIGNAL] = 6;
      style_weight[TAPS_PHASOR] = 3;
      foreach (track_weight[t]) track_weight[t] = 1;
      foreach (ctrl_weight[c]) ctrl_weight[c] = 1;
      pct_restart = 2;
      pct_track_switch = 4;
      pct_ctrl_switch = 3;
      pct_loop_change = 3;
      pct_odd_offsets = 15;
      pct_big_delta = 20;
      // FLL_PULLIN, NORM, FOUR_POINT, ADAPT, CARR_ORDER3, CODE_ORDER2, DE_CORR
      foreach (pct_opts[k]) pct_opts[k] = 50;
      profiles = 8'hFF;
      lock_words = 0;
      pct_side_peak = 0;
      pct_no_signal = 0;
    endfunction
  endclass

  function automatic int pick(grd_chan_rng rng, int weight[]);
    int total;
    int draw;
    total = 0;
    foreach (weight[k]) total += weight[k];
    draw = int'(rng.range(0, total - 1));
    foreach (weight[k]) begin
      if (draw < weight[k]) return k;
      draw -= weight[k];
    end
    return 0;
  endfunction

  function automatic longint clamp24(real x);
    if (x > 8388607.0) return 8388607;
    if (x < -8388608.0) return -8388608;
    return longint'(x);
  endfunction

  // One channel's stream of dumps as an engine would deliver them
  class loop_chan;
    int unsigned        ch;
    bit                 started;
    track_mode_e        track;
    ctrl_mode_e         ctrl;
    bit          [ 4:0] boc_ratio;
    int unsigned        len;
    bit          [31:0] loop_word        [   4];
    int                 tap_ofs          [TAPS];
    bit          [ 1:0] cfg_ver;
    tap_style_e         style;
    bit          [63:0] index;
    bit          [31:0] epoch;
    // Phasor stimulus: carrier phase and residual frequency in cycles per dump
    real                phase;
    real                freq;
    real                amp;
    real                code_err;
    real                samples_per_dump;
    real                noise_frac;
    int unsigned        dumps;
    // Data bits of bit_len epochs starting at epochs congruent to bit_phase, the overlay length
    int unsigned        bit_len;
    int unsigned        bit_phase;
    int unsigned        ovl_len;
    real                data;
    bit                 side_peak;
    bit                 no_signal;
    // Style of the first run, so that every style is seen on a few channels (-1: drawn)
    int                 first_style;

    function new(int unsigned ch);
      this.ch = ch;
      started = 0;
      cfg_ver = 0;
      dumps = 0;
      first_style = -1;
      noise_frac = 0.05;
    endfunction

    // Configuration of a new run, as START would make it active
    function void configure(grd_chan_rng rng, loop_knobs knobs);
      int pr[$];
      int choice;
      track = track_mode_e'(pick(rng, knobs.track_weight));
      ctrl  = ctrl_mode_e'(pick(rng, knobs.ctrl_weight));
      style = tap_style_e'(pick(rng, knobs.style_weight));
      if (!started && first_style >= 0) style = tap_style_e'(first_style);
      boc_ratio = rng.chance(20) ? 5'(rng.range(0, 31)) : 5'(rng.range(0, 6));
      len = rng.chance(20) ? int'(rng.range(CODE_LEN_MIN, CODE_LEN_MAX)) :
          int'(rng.range(CODE_LEN_MIN, 2046));
      for (int p = 0; p < LOOP_PROFILES; p++) if (knobs.profiles[p]) pr.push_back(p);
      choice = int'(rng.range(0, pr.size() - 1));
      draw_loop_words(rng, knobs, pr[choice]);
      draw_taps(rng, knobs);
      index = rng.next() & 64'h0000_0FFF_FFFF_FFFC;
      epoch = rng.chance(20) ? 32'(rng.next()) : 32'(rng.range(0, 5));
      phase = real'(rng.range(0, 999)) / 1000.0;
      freq = real'(rng.range(-200, 200)) / 1000.0;
      amp = real'(longint'(1) << rng.range(8, 22)) * (1.0 + real'(rng.range(0, 999)) / 1000.0);
      code_err = real'(rng.range(-600, 600)) / 1000.0;
      samples_per_dump = 4096.0;
      bit_len = knobs.lock_words ? int'(rng.range(2, 20)) : 0;
      bit_phase = int'(rng.range(0, 19));
      ovl_len = knobs.lock_words ? bit_len : (rng.chance(50) ? 0 : int'(rng.range(1, 16383)));
      data = 1.0;
      side_peak = rng.chance(knobs.pct_side_peak);
      no_signal = rng.chance(knobs.pct_no_signal);
    endfunction

    function void draw_loop_words(grd_chan_rng rng, loop_knobs knobs, int profile);
      loop_word0_t w0;
      loop_word1_t w1;
      w0 = '0;
      w0.profile = 3'(profile);
      w0.fll_pullin = rng.chance(knobs.pct_opts[0]);
      w0.norm = rng.chance(knobs.pct_opts[1]);
      w0.four_point = rng.chance(knobs.pct_opts[2]);
      w0.adapt = rng.chance(knobs.pct_opts[3]);
      w0.carr_order3 = rng.chance(knobs.pct_opts[4]);
      w0.code_order2 = rng.chance(knobs.pct_opts[5]);
      w0.de_corr = rng.chance(knobs.pct_opts[6]);
      w1 = '0;
      w1.aid_code = rng.chance(10) ? 16'hFFFF : 16'(rng.range(0, 65535));
      w1.aid_shift = rng.chance(10) ? 4'hF : 4'(rng.range(0, 15));
      // Reserved bits are stored and carried, so some runs set them
      if (rng.chance(10)) begin
        w0.reserved0 = 22'(rng.next());
        w1.reserved1 = 12'(rng.next());
      end
      loop_word[0] = w0;
      loop_word[1] = w1;
      if (knobs.lock_words) begin
        // CN0_OFS 30 dB, BIT_LEN, BIT_COUNT 2 to 4, LOSS_LIMIT 1 to 3, FL_RATIO 0.5 to 1
        loop_word[2] = {
          8'(rng.range(1, 3)), 1'b0, 6'(rng.range(2, 4)), 5'(rng.range(2, 20)), 12'd300
        };
        loop_word[3] = {24'(rng.next()), 8'(rng.range(32, 64))};
      end else begin
        loop_word[2] = 32'(rng.next());
        loop_word[3] = 32'(rng.next());
      end
    endfunction

    // Code early and late at +-d, subcarrier or very early and late at +-s, the rest anywhere
    function void draw_taps(grd_chan_rng rng, loop_knobs knobs);
      int d;
      int s;
      d = int'(rng.range(8, 256));
      s = int'(rng.range(16, 512));
      tap_ofs[0] = 0;
      tap_ofs[1] = d;
      tap_ofs[2] = -d;
      tap_ofs[3] = (track == TRACK_DE) ? 0 : s;
      tap_ofs[4] = (track == TRACK_DE) ? 0 : -s;
      for (int j = 5; j < TAPS; j++) tap_ofs[j] = int'(rng.range(-2048, 2047));
      if (rng.chance(knobs.pct_odd_offsets)) begin
        for (int j = 0; j < TAPS; j++) begin
          case (rng.range(
              0, 4
          ))
            0: tap_ofs[j] = -2048;
            1: tap_ofs[j] = 2047;
            2: tap_ofs[j] = 0;
            default: tap_ofs[j] = int'(rng.range(-2048, 2047));
          endcase
        end
      end
    endfunction

    static function bit [23:0] comp(longint v);
      return 24'(v);
    endfunction

    // Next dump; last is the update that returned for the previous one
    function dump_t next(grd_chan_rng rng, loop_knobs knobs, bit restart, bit have_last,
                         loop_upd_t last);
      dump_t d;
      bit first;
      bit [63:0] code;
      bit [63:0] sc;
      real data_sign;

      first = !started || restart;
      if (first) begin
        configure(rng, knobs);
        cfg_ver += 2'd1;
        started = 1;
      end else begin
        // A commit changes the mode at an integration boundary and bumps the version
        if (rng.chance(knobs.pct_track_switch)) begin
          track = track_mode_e'(pick(rng, knobs.track_weight));
          if (rng.chance(50)) draw_taps(rng, knobs);
          cfg_ver += 2'd1;
        end
        if (rng.chance(knobs.pct_ctrl_switch)) begin
          ctrl = ctrl_mode_e'(pick(rng, knobs.ctrl_weight));
          cfg_ver += 2'd1;
        end
        if (rng.chance(knobs.pct_loop_change)) begin
          loop_word0_t w0;
          w0 = loop_word[0];
          draw_loop_words(rng, knobs, int'(w0.profile));
          cfg_ver += 2'd1;
        end
      end

      // Phasor: the residual frequency is what the returned carrier rate left over
      if (!first && have_last) begin
        real applied;
        applied = real'($signed(last.carr_rate_loop)) * samples_per_dump / 281474976710656.0;
        phase += freq - applied;
      end else begin
        phase += freq;
      end
      if (style == TAPS_SIGNAL) phase = real'(rng.range(0, 9999)) / 10000.0;
      phase -= $floor(phase);
      code_err += real'(rng.range(-50, 50)) / 1000.0;
      if (code_err > 1.5 || code_err < -1.5) code_err = 0.0;

      d = '0;
      index += 64'(rng.range(512, 20000)) & ~64'd3;
      if (!first) epoch += (knobs.lock_words && !rng.chance(5)) ? 32'd1 : 32'(rng.range(1, 3));
      d.index = index;
      d.epoch = epoch;
      d.ch = CH_W'(ch);
      d.flags = '0;
      d.flags[DFLAG_FIRST] = first;
      d.flags[DFLAG_SAT] = rng.chance(5);
      d.flags[DFLAG_SHORT] = rng.chance(5);
      d.flags[DFLAG_COMMIT] = rng.chance(5);
      d.cfg_ver = cfg_ver;
      d.track = track;
      d.ctrl = ctrl;

      // Taps
      // Data bits change only at bit boundaries when the channel has them
      if (bit_len == 0) data = rng.chance(50) ? 1.0 : -1.0;
      else if ((epoch + bit_phase) % bit_len == 0 && rng.chance(50)) data = -data;
      data_sign = data;
      for (int j = 0; j < TAPS; j++) begin
        longint vi;
        longint vq;
        real shape;
        real noise;
        real a;
        real offset;
        case (style)
          TAPS_SIGNAL, TAPS_PHASOR: begin
            a = amp * data_sign;
            offset = code_err - real'(tap_ofs[j]) / 256.0;
            shape = 1.0 - ((offset < 0.0) ? -offset : offset);
            if (shape < 0.0) shape = 0.0;
            if (track == TRACK_BJ && j == 3 && rng.chance(40)) shape = 1.3;
            if (track == TRACK_BJ && j == 4 && rng.chance(30)) shape = 1.3;
            if (track == TRACK_DE && side_peak && (j == 5 || j == 6) && rng.chance(80)) shape = 1.2;
            if (no_signal) shape = (j == 0) ? 0.03 : 0.0;
            noise = amp * noise_frac;
            vi = clamp24(a * shape * $cos(TWO_PI * phase) + noise * rng.gauss());
            vq = clamp24(a * shape * $sin(TWO_PI * phase) + noise * rng.gauss());
          end
          TAPS_UNIFORM: begin
            vi = longint'($signed(24'(rng.next())));
            vq = longint'($signed(24'(rng.next())));
          end
          TAPS_SMALL: begin
            vi = rng.range(-8, 8);
            vq = rng.range(-8, 8);
          end
          TAPS_EXTREME: begin
            vi = extreme(rng);
            vq = extreme(rng);
          end
          default: begin
            vi = 0;
            vq = 0;
          end
        endcase
        d.taps[j][0] = comp(vi);
        d.taps[j][1] = comp(vq);
      end

      // Code and subcarrier phase: slaved modes keep S = R C_ext (the epoch-extended code phase),
      // the double estimator drifts from it
      code = {2'b00, 14'(rng.range(0, len - 1)), 48'(rng.next())};
      sc   = 64'(boc_ratio) * {16'(epoch * len + 32'(code[61:48])), code[47:0]};
      if (track == TRACK_DE) begin
        if (rng.chance(knobs.pct_big_delta)) begin
          case (rng.range(
              0, 3
          ))
            0: sc = rng.next();
            1: sc += 64'(rng.range(-3, 3)) << 48;
            2:
            sc += (64'd1 << 47) + 64'(rng.range(-4, 4)) - (rng.chance(50) ? (64'd1 << 48) : 64'd0);
            default: sc += 64'(rng.range(-(longint'(1) << 47), longint'(1) << 47));
          endcase
        end else begin
          sc += 64'(rng.range(-(longint'(1) << 44), longint'(1) << 44));
        end
      end
      d.code_chip = code[61:48];
      d.code_phase = code[47:0];
      d.sc_count = sc[63:48];
      d.sc_phase = sc[47:0];
      d.carr_cycles = 32'(rng.next());
      d.carr_phase = 48'(rng.next());
      d.ovl_idx = (ovl_len != 0) ? 14'(epoch % ovl_len) : 14'(0);
      d.carr_rate = 48'(rng.next());
      d.code_rate = 48'(rng.next());
      d.loop_word0 = '0;
      d.loop_word1 = '0;
      for (int k = 0; k < 4; k++) d.loop_cfg[k] = loop_word[k];
      d.boc_ratio = boc_ratio;
      d.code_len  = CODE_LEN_W'(len);
      for (int j = 0; j < TAPS; j++) d.tap_code_ofs[j] = TAP_OFS_W'(tap_ofs[j]);
      dumps++;
      return d;
    endfunction

    static function longint extreme(grd_chan_rng rng);
      case (rng.range(
          0, 5
      ))
        0: return -8388608;
        1: return 8388607;
        2: return 0;
        3: return 1;
        4: return -1;
        default: return -8388607;
      endcase
    endfunction
  endclass

  // Gain word: signed mantissa in [15:0], signed exponent in [20:16]
  function automatic bit [31:0] gain_word(int mantissa, int exponent);
    return {11'b0, 5'(exponent), 16'(mantissa)};
  endfunction

  // Random profile: gains over the whole range, thresholds biased to fire
  function automatic void random_profile(grd_chan_rng rng,
                                         output bit [31:0] words[LOOP_PROFILE_WORDS]);
    for (int w = 0; w < 10; w++) begin
      case (rng.range(
          0, 5
      ))
        0: words[w] = gain_word(int'(rng.range(-32768, 32767)), int'(rng.range(-16, 15)));
        1: words[w] = gain_word(rng.chance(50) ? 32767 : -32768, 15);
        2: words[w] = 32'(rng.next());
        3: words[w] = 0;
        default: words[w] = gain_word(int'(rng.range(-4000, 4000)), int'(rng.range(-16, 2)));
      endcase
    end
    words[LP_FLL] = {
      8'(rng.next()),
      rng.chance(70) ? 8'(rng.range(0, 6)) : 8'(rng.next()),
      rng.chance(50) ? 16'(rng.range(0, 4000)) : 16'(rng.next())
    };
    words[LP_DE] = {
      rng.chance(50) ? 16'(rng.range(0, 4000)) : 16'(rng.next()),
      rng.chance(50) ? 16'(rng.range(30000, 65535)) : 16'(rng.next())
    };
    words[LP_SPACING] = 32'(rng.next());
    words[LP_BJ] = rng.chance(70) ? {24'(rng.next()), 8'(rng.range(0, 4))} : 32'(rng.next());
    // LOCK0 and LOCK1 within their fields; bits outside the fields are the register case's
    words[14] = 32'(rng.next());
    words[15] = 32'(rng.next()) & 32'h0FFF_FFFF;
  endfunction

  // Phasor profile: a first-order FLL with a quarter of the error removed per dump, then a PLL
  function automatic void phasor_profile(grd_chan_rng rng,
                                         output bit [31:0] words[LOOP_PROFILE_WORDS]);
    foreach (words[w]) words[w] = 0;
    // KF0 = 0.25 2^31 / 4096 = 2^17
    words[LP_KF0] = gain_word(16384, 3);
    // PLL: proportional 0.2 and integral 0.02 of the phase error per dump (2^19 per unit)
    words[LP_KP1] = gain_word(26214, 2);
    words[LP_KP2] = gain_word(20972, -1);
    words[LP_KP3] = gain_word(int'(rng.range(0, 2000)), -6);
    words[LP_KF1] = gain_word(int'(rng.range(0, 4000)), 0);
    words[LP_KD1] = gain_word(int'(rng.range(1000, 8000)), 4);
    words[LP_KD2] = gain_word(int'(rng.range(0, 1000)), 0);
    words[LP_KS1] = gain_word(int'(rng.range(1000, 8000)), 4);
    words[LP_KS2] = gain_word(int'(rng.range(0, 1000)), 0);
    words[LP_FLL] = {8'h0, 8'(rng.range(2, 8)), 16'(rng.range(500, 3000))};
    words[LP_DE] = {16'(rng.range(1000, 2000)), 16'(rng.range(600, 20000))};
    words[LP_SPACING] = {13'h0, 3'(rng.range(0, 4)), 5'h0, 11'(rng.range(8, 64))};
    words[LP_BJ] = 32'(rng.range(2, 5));
    // Lock supervisor: CN0_LOG2 and PL_LOG2 2 to 4, PL_ON and PL_OFF in 2^-9 cycle, CONFIRM 1 to 4;
    // CL_ON and CL_OFF in dB-Hz, FL_THR 2 to 4, RJ_LIMIT 1 to 3
    words[14] = {
      8'(rng.range(1, 4)),
      8'(rng.range(40, 80)),
      8'(rng.range(10, 40)),
      4'(rng.range(2, 4)),
      4'(rng.range(2, 4))
    };
    words[15] = {
      4'h0, 4'(rng.range(1, 3)), 8'(rng.range(2, 4)), 8'(rng.range(30, 60)), 8'(rng.range(40, 80))
    };
  endfunction
endpackage
