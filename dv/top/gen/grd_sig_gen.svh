// Multi-satellite signal generator with a 4-bit ADC per port

localparam real GRD_TWO_PI = 6.283185307179586;
localparam real GRD_FS_NOMINAL = 32.736e6;

// One satellite as seen at one port
class grd_sat;
  int unsigned port;
  int unsigned code_slot;
  int unsigned len;
  bit          code[];
  int unsigned boc_ratio;
  bit          boc_cos;
  real         amp;
  // Chips per second including code Doppler, and code phase in chips at time 0
  real         chip_rate;
  real         code_phase0;
  // Carrier frequency at the port (Hz), its rate of change (Hz/s) and phase in cycles at time 0
  real         carr_freq;
  real         carr_dot;
  real         carr_phase0;
  // Chips of code Doppler per carrier cycle of Doppler, added to chip_rate
  real         code_per_cycle;
  // Data bits, one per data_epochs code periods
  int unsigned data_epochs;
  bit          data[];
  // Overlay code, one chip per code period from epoch 0
  bit          overlay[];
  // One reflected path
  real         mp_amp;
  real         mp_delay_chips;
  real         mp_phase;

  function new();
    len = 1023;
    boc_ratio = 0;
    boc_cos = 0;
    amp = 1.0;
    chip_rate = 1.023e6;
    code_phase0 = 0.0;
    carr_freq = 0.0;
    carr_dot = 0.0;
    carr_phase0 = 0.0;
    code_per_cycle = 0.0;
    data_epochs = 0;
    mp_amp = 0.0;
    mp_delay_chips = 0.0;
    mp_phase = 0.0;
  endfunction

  // Random memory code
  function void random_code(grd_rng rng, int unsigned length);
    len = length;
    code = new[len];
    foreach (code[k]) code[k] = rng.next32() >> 31;
  endfunction

  function void random_data(grd_rng rng, int unsigned epochs_per_bit, int unsigned bits);
    data_epochs = epochs_per_bit;
    data = new[bits];
    foreach (data[k]) data[k] = rng.next32() >> 31;
  endfunction

  // Baseband value (+1/-1) of code, subcarrier and data at a code phase in chips
  function real chip_value(real phase);
    real        whole;
    longint     epoch;
    longint     chip;
    real        sub;
    longint     sub_index;
    real        value;
    whole = $floor(phase);
    epoch = longint'($floor(whole / real'(len)));
    chip = longint'(whole) - epoch * longint'(len);
    value = code[chip] ? -1.0 : 1.0;
    if (boc_ratio != 0) begin
      sub = (phase - whole) * real'(boc_ratio);
      if (boc_cos) sub = sub + 0.5;
      sub_index = longint'($floor(sub));
      if (sub_index % 2 != 0) value = -value;
    end
    if (overlay.size() != 0) begin
      longint ovl_index;
      ovl_index = epoch % longint'(overlay.size());
      if (ovl_index < 0) ovl_index += longint'(overlay.size());
      if (overlay[ovl_index]) value = -value;
    end
    if (data_epochs != 0 && data.size() != 0) begin
      longint bit_index;
      bit_index = epoch / longint'(data_epochs);
      if (bit_index < 0) bit_index = -bit_index;
      if (data[bit_index % data.size()]) value = -value;
    end
    return value;
  endfunction

  // Carrier Doppler phase in cycles at time t
  function real doppler_cycles(real t);
    return carr_freq * t + 0.5 * carr_dot * t * t;
  endfunction

  function void add(real t, inout real re, inout real im);
    real phase;
    real carr;
    real v;
    phase = code_phase0 + chip_rate * t + code_per_cycle * doppler_cycles(t);
    carr = GRD_TWO_PI * (carr_phase0 + doppler_cycles(t));
    v = amp * chip_value(phase);
    re += v * $cos(carr);
    im += v * $sin(carr);
    if (mp_amp != 0.0) begin
      v = amp * mp_amp * chip_value(phase - mp_delay_chips);
      re += v * $cos(carr + mp_phase);
      im += v * $sin(carr + mp_phase);
    end
  endfunction
endclass

class grd_sig_gen;
  grd_rng      rng;
  int unsigned num_ports;
  grd_sat      sats[$];
  // Per port: noise sigma and DC offset in ADC levels, CW tone, pulses
  real         noise_sigma[];
  real         dc_i[];
  real         dc_q[];
  real         cw_amp[];
  real         cw_freq[];
  // Second tone, and a sweep of the first in Hz per second
  real         cw2_amp[];
  real         cw2_freq[];
  real         cw_sweep[];
  real         pulse_amp[];
  real         pulse_period[];
  real         pulse_width[];
  // Fixed codes override the signal when set (directed patterns)
  bit          fixed_en[];
  bit [3:0]    fixed_i[];
  bit [3:0]    fixed_q[];

  function new(bit [63:0] seed, int unsigned num_ports);
    rng = new(seed);
    this.num_ports = num_ports;
    noise_sigma = new[num_ports];
    dc_i = new[num_ports];
    dc_q = new[num_ports];
    cw_amp = new[num_ports];
    cw_freq = new[num_ports];
    cw2_amp = new[num_ports];
    cw2_freq = new[num_ports];
    cw_sweep = new[num_ports];
    pulse_amp = new[num_ports];
    pulse_period = new[num_ports];
    pulse_width = new[num_ports];
    fixed_en = new[num_ports];
    fixed_i = new[num_ports];
    fixed_q = new[num_ports];
    for (int p = 0; p < num_ports; p++) begin
      noise_sigma[p] = 4.0;
      dc_i[p] = 0.0;
      dc_q[p] = 0.0;
      cw_amp[p] = 0.0;
      cw_freq[p] = 0.0;
      cw2_amp[p] = 0.0;
      cw2_freq[p] = 0.0;
      cw_sweep[p] = 0.0;
      pulse_amp[p] = 0.0;
      pulse_period[p] = 0.0;
      pulse_width[p] = 0.0;
      fixed_en[p] = 0;
      fixed_i[p] = 0;
      fixed_q[p] = 0;
    end
  endfunction

  // ADC: level 2c - 15 for code c
  static function bit [3:0] adc(real x);
    real c;
    c = $floor((x + 16.0) / 2.0);
    if (c < 0.0) c = 0.0;
    if (c > 15.0) c = 15.0;
    return 4'(int'(c));
  endfunction

  // Codes of port p for a sample taken at signal time t (seconds)
  virtual function void sample(int unsigned p, real t, output bit [3:0] code_i, output bit [3:0] code_q);
    real re;
    real im;
    if (fixed_en[p]) begin
      code_i = fixed_i[p];
      code_q = fixed_q[p];
      return;
    end
    re = dc_i[p];
    im = dc_q[p];
    foreach (sats[s]) if (sats[s].port == p) sats[s].add(t, re, im);
    if (cw_amp[p] != 0.0) begin
      real phase;
      if (cw_sweep[p] == 0.0) phase = GRD_TWO_PI * cw_freq[p] * t;
      else phase = GRD_TWO_PI * (cw_freq[p] * t + 0.5 * cw_sweep[p] * t * t);
      re += cw_amp[p] * $cos(phase);
      im += cw_amp[p] * $sin(phase);
    end
    if (cw2_amp[p] != 0.0) begin
      re += cw2_amp[p] * $cos(GRD_TWO_PI * cw2_freq[p] * t);
      im += cw2_amp[p] * $sin(GRD_TWO_PI * cw2_freq[p] * t);
    end
    if (pulse_amp[p] != 0.0 && pulse_period[p] > 0.0) begin
      real since;
      since = t - pulse_period[p] * $floor(t / pulse_period[p]);
      if (since < pulse_width[p]) begin
        re += pulse_amp[p];
        im -= pulse_amp[p];
      end
    end
    if (noise_sigma[p] != 0.0) begin
      re += noise_sigma[p] * rng.gauss();
      im += noise_sigma[p] * rng.gauss();
    end
    code_i = adc(re);
    code_q = adc(im);
  endfunction

  // A satellite with a random code, placed in a code slot
  function grd_sat add_sat(int unsigned port, int unsigned slot, int unsigned len, real amp,
                           real doppler_hz, int unsigned boc_ratio = 0, bit boc_cos = 0);
    grd_sat sat;
    sat = new();
    sat.port = port;
    sat.code_slot = slot;
    sat.random_code(rng, len);
    sat.amp = amp;
    sat.boc_ratio = boc_ratio;
    sat.boc_cos = boc_cos;
    sat.carr_freq = doppler_hz;
    // Code Doppler of an L1 signal
    sat.chip_rate = 1.023e6 * (1.0 + doppler_hz / 1575.42e6);
    sat.code_phase0 = real'(rng.range(0, int'(len) - 1)) + rng.uniform();
    sat.carr_phase0 = rng.uniform();
    sats.push_back(sat);
    return sat;
  endfunction
endclass
