// Antenna array for the signal generator: element geometry, sources with directions, one ADC per element

typedef enum int {
  ARRAY_SRC_SAT,
  ARRAY_SRC_NOISE,
  ARRAY_SRC_CW,
  ARRAY_SRC_PULSE
} grd_array_src_e;

// One source seen by every element; powers are relative to one element's thermal noise
class grd_array_src;
  grd_array_src_e kind;
  real            azimuth_deg;
  real            elevation_deg;
  // Complex power over the element's noise power (J/N or C/N linear)
  real            power;
  real            freq;
  real            phase0;
  // Active for t_on <= t < t_off (seconds of signal time)
  real            t_on;
  real            t_off;
  real            pulse_period;
  real            pulse_width;
  grd_sat         sat;

  function new(grd_array_src_e kind, real azimuth_deg, real elevation_deg);
    this.kind = kind;
    this.azimuth_deg = azimuth_deg;
    this.elevation_deg = elevation_deg;
    power = 0.0;
    freq = 0.0;
    phase0 = 0.0;
    t_on = -1.0e9;
    t_off = 1.0e9;
    pulse_period = 0.0;
    pulse_width = 0.0;
    sat = null;
  endfunction

  function bit active(real t);
    if (t < t_on || t >= t_off) return 0;
    if (kind == ARRAY_SRC_PULSE && pulse_period > 0.0)
      return (t - pulse_period * $floor(t / pulse_period)) < pulse_width;
    return 1;
  endfunction

  // East, north and up components of the arrival direction
  function void direction(output real east, output real north, output real up);
    real az;
    real el;
    az = azimuth_deg * GRD_TWO_PI / 360.0;
    el = elevation_deg * GRD_TWO_PI / 360.0;
    east = $cos(el) * $sin(az);
    north = $cos(el) * $cos(az);
    up = $sin(el);
  endfunction

  function real separation_deg(grd_array_src other);
    real e0;
    real n0;
    real u0;
    real e1;
    real n1;
    real u1;
    real c;
    direction(e0, n0, u0);
    other.direction(e1, n1, u1);
    c = e0 * e1 + n0 * n1 + u0 * u1;
    if (c > 1.0) c = 1.0;
    if (c < -1.0) c = -1.0;
    return $acos(c) * 360.0 / GRD_TWO_PI;
  endfunction
endclass

// Every element is sampled on one clock, so the elements of one instant are computed together at
// the first call for that instant, whatever order the port processes call in.
class grd_array_gen extends grd_sig_gen;
  int unsigned  num_elements;
  // Element positions in wavelengths
  real          pos_east[];
  real          pos_north[];
  // Element response to external sources (gain and phase mismatch)
  real          mismatch_gain[];
  real          mismatch_phase[];
  // ADC input levels per unit of analog amplitude (the element's own loading)
  real          loading[];
  grd_array_src sources[$];
  bit           array_en;

  real          cache_t;
  bit           cache_valid;
  bit [3:0]     cache_i[];
  bit [3:0]     cache_q[];
  // The same instant without the satellites, from the same noise draws, for the SNR estimates
  bit [3:0]     twin_i[];
  bit [3:0]     twin_q[];
  // Twin codes of every call, per element, in the order of the element's sample edges
  bit           twin_log_en;
  bit [7:0]     twin_log[][$];

  function new(bit [63:0] seed, int unsigned num_ports);
    super.new(seed, num_ports);
    num_elements = num_ports;
    pos_east = new[num_ports];
    pos_north = new[num_ports];
    mismatch_gain = new[num_ports];
    mismatch_phase = new[num_ports];
    loading = new[num_ports];
    cache_i = new[num_ports];
    cache_q = new[num_ports];
    twin_i = new[num_ports];
    twin_q = new[num_ports];
    twin_log = new[num_ports];
    twin_log_en = 0;
    cache_valid = 0;
    array_en = 1;

    // Two elements on an east line, or a 2x2 square, at half a wavelength
    for (int k = 0; k < num_ports; k++) begin
      pos_east[k] = 0.5 * real'(k % 2);
      pos_north[k] = 0.5 * real'(k / 2);
      mismatch_gain[k] = 1.0;
      mismatch_phase[k] = 0.0;
      loading[k] = 4.0;
    end
  endfunction

  // Gain spread in dB and phase spread in degrees, uniform, element 0 included
  function void random_mismatch(real gain_db, real phase_deg);
    for (int k = 0; k < num_elements; k++) begin
      mismatch_gain[k] = $pow(10.0, gain_db * (2.0 * rng.uniform() - 1.0) / 20.0);
      mismatch_phase[k] = phase_deg * (2.0 * rng.uniform() - 1.0) * GRD_TWO_PI / 360.0;
    end
  endfunction

  // Loading for an rms per component of rms_levels at the ADC with every source on, spread by
  // spread_db per element
  function void set_loading(real rms_levels, real spread_db = 0.0);
    for (int k = 0; k < num_elements; k++) begin
      real total;
      total = 1.0;
      foreach (sources[s])
        if (sources[s].kind != ARRAY_SRC_SAT) total += sources[s].power * mismatch_gain[k] * mismatch_gain[k];
      loading[k] = rms_levels * $pow(10.0, spread_db * (2.0 * rng.uniform() - 1.0) / 20.0) /
                   $sqrt(total / 2.0);
    end
  endfunction

  // Sources
  function grd_array_src add_sat_dir(int unsigned slot, int unsigned len, real cn0_dbhz, real doppler_hz,
                                     real azimuth_deg, real elevation_deg);
    grd_array_src src;
    src = new(ARRAY_SRC_SAT, azimuth_deg, elevation_deg);
    src.sat = add_sat(0, slot, len, 1.0, doppler_hz);
    // The base generator adds its satellites per port; this one adds them through the array
    void'(sats.pop_back());
    src.power = $pow(10.0, cn0_dbhz / 10.0) / GRD_FS_NOMINAL;
    src.sat.amp = $sqrt(src.power);
    sources.push_back(src);
    return src;
  endfunction

  function grd_array_src add_noise_jammer(real jn_db, real azimuth_deg, real elevation_deg);
    grd_array_src src;
    src = new(ARRAY_SRC_NOISE, azimuth_deg, elevation_deg);
    src.power = $pow(10.0, jn_db / 10.0);
    sources.push_back(src);
    return src;
  endfunction

  function grd_array_src add_cw_jammer(real jn_db, real freq_hz, real azimuth_deg, real elevation_deg);
    grd_array_src src;
    src = new(ARRAY_SRC_CW, azimuth_deg, elevation_deg);
    src.power = $pow(10.0, jn_db / 10.0);
    src.freq = freq_hz;
    src.phase0 = rng.uniform();
    sources.push_back(src);
    return src;
  endfunction

  function grd_array_src add_pulse_jammer(real jn_db, real freq_hz, real period_s, real width_s,
                                          real azimuth_deg, real elevation_deg);
    grd_array_src src;
    src = add_cw_jammer(jn_db, freq_hz, azimuth_deg, elevation_deg);
    src.kind = ARRAY_SRC_PULSE;
    src.pulse_period = period_s;
    src.pulse_width = width_s;
    return src;
  endfunction

  // Phase of arrival at element k, in radians
  function real arrival_phase(grd_array_src src, int k);
    real east;
    real north;
    real up;
    src.direction(east, north, up);
    return GRD_TWO_PI * (pos_east[k] * east + pos_north[k] * north) + mismatch_phase[k];
  endfunction

  // Every element at signal time t
  function void compute(real t);
    real re[];
    real im[];
    real sat_re[];
    real sat_im[];
    re = new[num_elements];
    im = new[num_elements];
    sat_re = new[num_elements];
    sat_im = new[num_elements];
    foreach (re[k]) begin
      re[k] = 0.0;
      im[k] = 0.0;
      sat_re[k] = 0.0;
      sat_im[k] = 0.0;
    end

    // External sources through each element's response
    foreach (sources[s]) begin
      grd_array_src src;
      real v_re;
      real v_im;
      src = sources[s];
      if (!src.active(t)) continue;
      v_re = 0.0;
      v_im = 0.0;
      case (src.kind)
        ARRAY_SRC_SAT: src.sat.add(t, v_re, v_im);
        ARRAY_SRC_NOISE: begin
          v_re = $sqrt(src.power / 2.0) * rng.gauss();
          v_im = $sqrt(src.power / 2.0) * rng.gauss();
        end
        default: begin
          real phase;
          phase = GRD_TWO_PI * (src.freq * t + src.phase0);
          v_re = $sqrt(src.power) * $cos(phase);
          v_im = $sqrt(src.power) * $sin(phase);
        end
      endcase
      for (int k = 0; k < num_elements; k++) begin
        real a;
        real e_re;
        real e_im;
        a = arrival_phase(src, k);
        e_re = mismatch_gain[k] * (v_re * $cos(a) - v_im * $sin(a));
        e_im = mismatch_gain[k] * (v_re * $sin(a) + v_im * $cos(a));
        re[k] += e_re;
        im[k] += e_im;
        if (src.kind == ARRAY_SRC_SAT) begin
          sat_re[k] += e_re;
          sat_im[k] += e_im;
        end
      end
    end

    // Thermal noise of unit power, loading and the ADC
    for (int k = 0; k < num_elements; k++) begin
      re[k] += $sqrt(0.5) * rng.gauss();
      im[k] += $sqrt(0.5) * rng.gauss();
      cache_i[k] = adc(loading[k] * re[k] + dc_i[k]);
      cache_q[k] = adc(loading[k] * im[k] + dc_q[k]);
      twin_i[k] = adc(loading[k] * (re[k] - sat_re[k]) + dc_i[k]);
      twin_q[k] = adc(loading[k] * (im[k] - sat_im[k]) + dc_q[k]);
    end
    cache_t = t;
    cache_valid = 1;
  endfunction

  virtual function void sample(int unsigned p, real t, output bit [3:0] code_i, output bit [3:0] code_q);
    if (!array_en) begin
      super.sample(p, t, code_i, code_q);
      return;
    end
    if (fixed_en[p]) begin
      code_i = fixed_i[p];
      code_q = fixed_q[p];
      if (twin_log_en) twin_log[p].push_back({code_i, code_q});
      return;
    end
    if (!cache_valid || t != cache_t) compute(t);
    code_i = cache_i[p];
    code_q = cache_q[p];
    if (twin_log_en) twin_log[p].push_back({twin_i[p], twin_q[p]});
  endfunction
endclass
