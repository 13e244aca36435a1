// Loop profiles from standard loop design formulas, shared by the closed-loop testbenches

// Loop design of one channel, turned into a profile by design_profile()
typedef struct {
  real fll_gain;
  real pll_bw;
  bit  third_order;
  real assist;
  real dll_gain;
  real dll_int;
  real code_slope;
  real sll_gain;
  real sc_slope;
  int  fll_thr;
  int  fll_count;
  int  bj_thr;
  int  alpha;
  int  beta;
  int  narrow;
  int  step_log2;
} loop_design_t;

function automatic real real_abs(real x);
  return (x < 0.0) ? -x : x;
endfunction

// Gain word (mantissa, exponent) nearest to a real multiplier of the discriminator
function automatic bit [31:0] gain_of(real value);
  int k;
  int m;
  if (value == 0.0) return 0;
  k = -16;
  while (k < 15 && real_abs(value) / (2.0 ** k) >= 32767.0) k++;
  m = int'(value / (2.0 ** k));
  return {11'b0, 5'(k), 16'(m)};
endfunction

// Profile words from standard loop design formulas. T is the update interval, N = T fs its length
// in samples. Units: e_p and e_f in 2^-17 cycle, D_code and D_sc in 2^-14 of a slope unit, rates
// in 2^-48 per sample.
//  - FLL, first order: each update removes fll_gain of the frequency error, so
//    KF0 = fll_gain 2^31 / N (noise bandwidth about fll_gain / 4T).
//  - PLL, second order (noise bandwidth B): w0 = B / 0.53, KP1 = 1.414 w0 2^31 / fs and
//    KP2 = w0^2 T 2^31 / fs. Third order: w0 = B / 0.7845, KP1 = 2.4 w0, KP2 = 1.1 w0^2 T and
//    KP3 = w0^3 T^2, each times 2^31 / fs.
//  - FLL assist in PLL mode: KF1 = assist 2^31 / N.
//  - DLL and SLL, first order with carrier aiding: a discriminator of S per chip (per sub-chip)
//    near lock, and dll_gain of the error removed per update, give KD1 = dll_gain 2^34 / (S N);
//    the integral path KD2 uses dll_int the same way.
function automatic void design_profile(loop_design_t d, real samples, real fs,
                                       output bit [31:0] words[LOOP_PROFILE_WORDS]);
  real t;
  real w0;
  t = samples / fs;
  foreach (words[w]) words[w] = 0;
  words[LP_KF0] = gain_of(d.fll_gain * 2147483648.0 / samples);
  if (d.third_order) begin
    w0 = d.pll_bw / 0.7845;
    words[LP_KP1] = gain_of(2.4 * w0 * 2147483648.0 / fs);
    words[LP_KP2] = gain_of(1.1 * w0 * w0 * t * 2147483648.0 / fs);
    words[LP_KP3] = gain_of(w0 * w0 * w0 * t * t * 2147483648.0 / fs);
  end else begin
    w0 = d.pll_bw / 0.53;
    words[LP_KP1] = gain_of(1.414 * w0 * 2147483648.0 / fs);
    words[LP_KP2] = gain_of(w0 * w0 * t * 2147483648.0 / fs);
  end
  words[LP_KF1] = gain_of(d.assist * 2147483648.0 / samples);
  words[LP_KD1] = gain_of(d.dll_gain * 17179869184.0 / (d.code_slope * samples));
  words[LP_KD2] = gain_of(d.dll_int * 17179869184.0 / (d.code_slope * samples));
  if (d.sc_slope != 0.0) begin
    words[LP_KS1] = gain_of(d.sll_gain * 17179869184.0 / (d.sc_slope * samples));
    words[LP_KS2] = gain_of(d.dll_int * 17179869184.0 / (d.sc_slope * samples));
  end
  words[LP_FLL] = {8'h0, 8'(d.fll_count), 16'(d.fll_thr)};
  words[LP_DE] = {16'(d.beta), 16'(d.alpha)};
  words[LP_SPACING] = {13'h0, 3'(d.step_log2), 5'h0, 11'(d.narrow)};
  words[LP_BJ] = 32'(d.bj_thr);
endfunction

// Design for a strong signal (about 74 dB-Hz) and updates every 700 to 1,000 samples: an FLL
// that removes a quarter of the error per update, a PLL of B T = 0.05 and a DLL removing a tenth
// of the code error per update. The FLL hands over after 12 updates with |e_f| under three
// sigma of its noise (about 0.007 cycle at this C/N0), by which time it is within some 30 Hz.
function automatic loop_design_t default_design(real samples, real fs);
  loop_design_t d;
  d.fll_gain = 0.25;
  d.pll_bw = 0.05 * fs / samples;
  d.third_order = 0;
  d.assist = 0.0;
  d.dll_gain = 0.1;
  d.dll_int = 0.0;
  d.code_slope = 2.0;
  d.sll_gain = 0.1;
  d.sc_slope = 0.0;
  d.fll_thr = 2700;
  d.fll_count = 12;
  d.bj_thr = 0;
  d.alpha = 655;
  d.beta = 1311;
  d.narrow = 0;
  d.step_log2 = 0;
  return d;
endfunction

// BOC channels update every 2,048 samples (a 256-chip code at four samples per sub-chip), so
// their loops are made wider to settle within some 30 updates: a third of the frequency error
// per FLL update, B T = 0.08 for the PLL, hand-over after 8 quiet updates and 0.15 of the code
// error per DLL update
function automatic loop_design_t boc_design(real samples, real fs);
  loop_design_t d;
  d = default_design(samples, fs);
  d.fll_gain = 0.35;
  d.pll_bw = 0.08 * fs / samples;
  d.fll_count = 8;
  d.dll_gain = 0.15;
  d.sll_gain = 0.15;
  return d;
endfunction

